# LAYER CAPACITY
# The cells have their pins on Metal1 and the router starts at Metal2, so every pin
# access via lands on Metal2. The platform's flat 5% reserve let the global router
# fill Metal2 and Metal3 while Metal4 and Metal5 stayed almost empty, and the detailed
# router then met thousands of Metal2 shorts. Reserving more of the two lower layers
# moves long wires up and leaves Metal2 to pin access.
set_global_routing_layer_adjustment Metal2 0.50
set_global_routing_layer_adjustment Metal3 0.30
set_global_routing_layer_adjustment Metal4-$::env(MAX_ROUTING_LAYER) 0.10

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
