#!/usr/bin/env python3
"""Known values for the self-test generator and compressor checks.

Written from the Self-test section of the interface specification, without
the SystemVerilog model. The printed constants are typed into
lvt_model_bist_test.sv.
"""

MASK32 = 0xFFFF_FFFF


def lfsr_step(state):
    return (state >> 1) ^ (0x8020_0003 if state & 1 else 0)


def generator_start(seed, index):
    constant = (0x9E37_79B9 * (index + 1)) & MASK32
    value = seed ^ constant
    return value if value else constant


def generator_words(seed, index, count):
    state = generator_start(seed, index)
    words = []
    for _ in range(count):
        words.append(state)
        for _ in range(32):
            state = lfsr_step(state)
    return words


def misr(width, vectors):
    state = 0
    top = 1 << (width - 1)
    keep = (1 << width) - 1
    for vector in vectors:
        feedback = 0x1B if state & top else 0
        state = ((state << 1) ^ feedback ^ vector) & keep
    return state


def signature(width, state):
    value = 0
    for k in range(width - 1, -1, -1):
        top = value >> 31
        value = ((value << 1) | ((state >> k) & 1)) & MASK32
        if top:
            value ^= 0x04C1_1DB7
    return value


# TEST CONFIGURATIONS
FIELD_IDS = {
    "UART_DATA": 1, "UART_PARITY": 2, "UART_FRAME_ERR": 4, "SPI_WORD": 8,
    "SPI_CS_ABORT": 9, "I2C_START": 12, "I2C_ADDR": 15, "I2C_DATA": 18,
    "LIN_PID": 22, "LIN_CHECKSUM_ERR": 27, "CAN_ID": 33, "CAN_DLC": 36,
    "CAN_CRC": 38, "CAN_STUFF_ERR": 41, "BITRATE_ERR": 56,
}
TABLE = [("UART_DATA", 8, 0), ("SPI_WORD", 32, 1), ("I2C_DATA", 8, 1), ("LIN_PID", 8, 0),
         ("CAN_DLC", 4, 1), ("CAN_CRC", 15, 1), ("UART_PARITY", 1, 0), ("SPI_WORD", 12, 0)]
ERRORS = ["UART_FRAME_ERR", "CAN_STUFF_ERR", "LIN_CHECKSUM_ERR", "BITRATE_ERR"]
MASKS = [0xF, 0xFF, 0xFFFF, MASK32]


def bit(value, k):
    return (value >> k) & 1


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def rotate_right(value, amount):
    return ((value >> amount) | (value << (32 - amount))) & MASK32


def comparator(x0, x1, x2):
    mask = MASKS[bits(x0, 13, 12)]
    kind = bits(x0, 3, 2)
    a = x1 & mask
    b = x2 & mask
    if kind < 2:
        for j in range(1, bits(x0, 15, 14) + 1):
            b &= rotate_right(x2, 8 * j)
    elif bit(x0, 16) and a > b:
        a, b = b, a
    return {
        "enable": bit(x0, 0) | bit(x0, 1),
        "kind": kind,
        "any": bit(x0, 8) | bit(x0, 18),
        "occurrence": ((bit(x0, 10) & bit(x0, 17)) << 1) | bit(x0, 9),
        "a": a,
        "b": b,
        "x0": x0,
    }


def high(x, n):
    if bit(x, 22) and bit(x, 23) and bits(x, 29, 24) < n:
        return 1 << bits(x, 29, 24)
    return 0


def counter_limit(x):
    return bits(x, 11, 8) + 1 + high(x, 24)


def timer_length(x, spc):
    return spc + bits(x, 15, 8) + high(x, 39)


def holdoff(x, spc):
    use = bit(x, 21)
    return (spc + bits(x, 15, 8) + (high(x, 39) if use else 0),
            bits(x, 19, 16) + 1 + (high(x, 24) if use else 0))


def condition(x, slots):
    return {
        "top_and": bit(x, 2) & bit(x, 3),
        "slot_and": [bit(x, 10 + s) & bit(x, 14 + s % 2) for s in range(slots)],
    }


# FIELD GENERATOR
LANE_BITS = 36
MARKER_BITS = 13


def pack_lane(lane):
    value = 0
    for name, width in (("valid", 1), ("field", 6), ("occurrence", 4), ("value", 1),
                        ("weight", 5), ("width_m1", 5), ("first", 1), ("last", 1),
                        ("msb_first", 1), ("err_valid", 1), ("err_field", 6), ("pos", 4)):
        value = (value << width) | lane.get(name, 0)
    return value


def pack_marker(marker):
    value = 0
    for name, width in (("valid", 1), ("frame_start", 1), ("abort", 1), ("field", 6),
                        ("pos", 4)):
        value = (value << width) | marker.get(name, 0)
    return value


class FieldGenerator:
    def __init__(self, lanes, spc, comparators):
        self.lanes = lanes
        self.spacing = spc // lanes
        self.comparators = comparators
        self.open = False

    def word(self, r, q):
        lanes_used = min(bits(r, 1, 0) + 1, self.lanes)
        g0 = min(bits(r, 23, 22), self.lanes - 1)
        markers = []
        if bit(r, 20) and bit(r, 21):
            start = bit(r, 24)
            event = ("I2C_START" if start else "SPI_CS_ABORT") if bit(r, 25) else None
            markers.append({"valid": 1, "frame_start": start, "abort": 1 - start,
                            "field": FIELD_IDS[event] if event else 0,
                            "pos": g0 * self.spacing})
            if g0 < self.lanes - 1 and bit(r, 26):
                markers.append({"valid": 1, "frame_start": bit(r, 27), "abort": 1 - bit(r, 27),
                                "pos": (self.lanes - 1) * self.spacing})
        reference = self.comparators[bits(q, 3, 2)]
        closed = 0
        lanes = []
        for i in range(lanes_used):
            pos = i * self.spacing + bits(r, 15 + 2 * i, 14 + 2 * i)
            while closed < len(markers) and markers[closed]["pos"] <= pos:
                self.open = False
                closed += 1
            lane = {"valid": 1, "pos": pos}
            if not self.open:
                self.open = True
                self.has_reference = bit(q, 0) | bit(q, 1)
                x0 = reference["x0"]
                self.entry = bits(x0, 6, 4) if self.has_reference and not bit(x0, 7) \
                    else bits(r, 30, 28)
                self.occurrence = reference["occurrence"] if bit(q, 5) else bit(r, 31)
                self.reference = reference["b"] if bit(q, 4) else reference["a"]
                self.count = 0
                lane["first"] = 1
            name, width, msb_first = TABLE[self.entry]
            weight = width - 1 - self.count if msb_first else self.count
            flip = bit(q, 8 + 3 * i) & bit(q, 9 + 3 * i) & bit(q, 10 + 3 * i) & bit(r, 2 + i)
            lane["value"] = bit(self.reference, weight) ^ flip if self.has_reference \
                else bit(r, 2 + i)
            lane.update(field=FIELD_IDS[name], occurrence=self.occurrence, weight=weight,
                        width_m1=width - 1, msb_first=msb_first)
            self.count += 1
            if self.count == width:
                lane["last"] = 1
                self.open = False
            if bit(r, 5 + i) and bit(r, 8 + i) and bit(r, 11 + i):
                lane["err_valid"] = 1
                lane["err_field"] = FIELD_IDS[ERRORS[(bit(r, 2 + i) << 1) | bit(r, 31)]]
            lanes.append(lane)
        if closed < len(markers):
            self.open = False
        vector = 0
        for i, lane in enumerate(lanes):
            vector |= pack_lane(lane) << (LANE_BITS * i)
        for m, marker in enumerate(markers):
            vector |= pack_marker(marker) << (LANE_BITS * self.lanes + MARKER_BITS * m)
        return vector


# Slot 0 of a build over one period, comparators from the seed's first
# configuration words
def field_signature(seed, lanes, spc, words):
    config = generator_words(seed, 9, 12)
    comparators = [comparator(*config[3 * c:3 * c + 3]) for c in range(4)]
    generator = FieldGenerator(lanes, spc, comparators)
    stream = generator_words(seed, 4, 2 * words)
    width = LANE_BITS * lanes + 2 * MARKER_BITS
    vectors = [generator.word(stream[2 * w], stream[2 * w + 1]) for w in range(words)]
    state = misr(width, vectors)
    return state, signature(width, state)


def main():
    for index in (0, 4, 8, 9):
        words = generator_words(1, index, 4)
        print(f"seed 1 generator {index}: " + " ".join(f"{w:08x}" for w in words))
    print(f"seed 0x9e3779b9 generator 0 start: {generator_start(0x9E37_79B9, 0):08x}")

    record_vectors = [(k * 0x1234_5678_9ABC_DEF0_1234_5) & ((1 << 85) - 1) for k in range(1, 9)]
    state = misr(96, record_vectors)
    print(f"record misr: {state:024x} signature {signature(96, state):08x}")

    wide = [(1 << 97) | (k << 40) | k for k in range(1, 6)]
    state = misr(98, wide)
    print(f"fe misr 98: {state:025x} signature {signature(98, state):08x}")
    wide = [(1 << 133) | (k << 70) | k for k in range(1, 6)]
    state = misr(134, wide)
    print(f"fe misr 134: {state:034x} signature {signature(134, state):08x}")

    # crafted configuration words
    mask_kind = comparator(0x0000_F001, 0x1234_5678, 0x0F0F_FFFF)
    print(f"mask kind, three rotations: b {mask_kind['b']:08x}")
    mask_kind = comparator(0x0000_7001, 0x1234_5678, 0xF0FF_0FFF)
    print(f"mask kind, one rotation: b {mask_kind['b']:08x}")
    swapped = comparator(0x0007_3609, 0x9000_0001, 0x1000_0000)
    print(f"range kind, swap: a {swapped['a']:08x} b {swapped['b']:08x}"
          f" occurrence {swapped['occurrence']} any {swapped['any']}")
    kept = comparator(0x0000_1609, 0x0000_0091, 0x0000_0010)
    print(f"range kind, no swap: a {kept['a']:08x} b {kept['b']:08x}"
          f" occurrence {kept['occurrence']} any {kept['any']}")
    print(f"counter limit: {counter_limit(0x17C0_0F00)} {counter_limit(0x18C0_0F00)}"
          f" {counter_limit(0x1740_0F00)}")
    print(f"timer length spc 16: {timer_length(0x26C0_FF00, 16)} {timer_length(0x27C0_FF00, 16)}")
    print(f"holdoff spc 8: {holdoff(0x26EF_FF00, 8)} {holdoff(0x26CF_FF00, 8)}"
          f" {holdoff(0x17EF_0000, 8)}")
    print(f"condition: {condition(0x0000_FC0C, 4)} {condition(0x0000_5C04, 4)}")

    for lanes, spc in ((3, 16), (2, 8)):
        state, value = field_signature(1, lanes, spc, 512)
        print(f"field generator seed 1 spc {spc}, 512 words: signature {value:08x}")


if __name__ == "__main__":
    main()
