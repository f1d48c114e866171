"""TREE session stimulus of the large build, written from the Self-test section of the specification."""

# BUILD
NUM_SLOTS = 4
SPC = 16
LANES = 3
NUM_STATES = 8
NUM_COUNTERS = 4
NUM_TIMERS = 2
NUM_CONDITIONS = 8
NUM_COMPARATORS = 4
NUM_BRANCHES = 4
NUM_QUALIFIERS = 2
NUM_MARKERS = 2
LANE_SPACING = SPC // LANES
PERIOD_WORDS = 512
CONFIG_WORDS = 95
EPOCH_MASK = 7

# FIELD IDS
FIELD = {
    'FIELD_NONE': 0, 'UART_DATA': 1, 'UART_PARITY': 2, 'UART_FRAME_ERR': 4, 'SPI_WORD': 8,
    'SPI_CS_ABORT': 9, 'I2C_START': 12, 'I2C_ADDR': 15, 'I2C_DATA': 18, 'LIN_PID': 22,
    'LIN_CHECKSUM_ERR': 27, 'CAN_ID': 33, 'CAN_DLC': 36, 'CAN_CRC': 38, 'CAN_STUFF_ERR': 41,
    'BITRATE_ERR': 56,
}

# Instance table: field, width, MSB first
INSTANCES = [
    ('UART_DATA', 8, False), ('SPI_WORD', 32, True), ('I2C_DATA', 8, True), ('LIN_PID', 8, False),
    ('CAN_DLC', 4, True), ('CAN_CRC', 15, True), ('UART_PARITY', 1, False), ('SPI_WORD', 12, False),
]
ERRORS = ['UART_FRAME_ERR', 'CAN_STUFF_ERR', 'LIN_CHECKSUM_ERR', 'BITRATE_ERR']
CMP_FIELDS = [
    'UART_DATA', 'SPI_WORD', 'I2C_DATA', 'LIN_PID', 'CAN_DLC', 'CAN_CRC', 'UART_PARITY', 'SPI_WORD',
    'I2C_START', 'SPI_CS_ABORT', 'UART_FRAME_ERR', 'CAN_STUFF_ERR', 'LIN_CHECKSUM_ERR',
    'BITRATE_ERR', 'CAN_ID', 'I2C_ADDR',
]
CMP_MASKS = [0xF, 0xFF, 0xFFFF, 0xFFFF_FFFF]

# PACKED TYPES OF lvt_pkg, first member most significant
TAG_T = [('valid', 1), ('epoch', 3)]
LANE_T = [('valid', 1), ('field', 6), ('occurrence', 4), ('value', 1), ('weight', 5),
          ('width_m1', 5), ('first', 1), ('last', 1), ('msb_first', 1), ('err_valid', 1),
          ('err_field', 6), ('pos', 4)]
MARKER_T = [('valid', 1), ('frame_start', 1), ('abort', 1), ('field', 6), ('pos', 4)]
CMP_T = [('enable', 1), ('kind', 2), ('field', 6), ('occ_any', 1), ('occurrence', 4),
         ('format', 1), ('a', 32), ('b', 32)]
COND_T = [('enable', 1), ('cmp_mask', 16), ('slot_and', 4), ('slot_mask', 4), ('qual_mask', 2),
          ('top_and', 1)]
BRANCH_T = [('enable', 1), ('kind', 2), ('index', 3), ('window', 2), ('window_timer', 1),
            ('action', 2), ('target', 3)]
COUNTER_T = [('state', 3), ('cond', 3), ('limit', 25)]
TIMER_T = [('state', 3), ('length', 40)]
HOLDOFF_T = [('by_events', 1), ('cond', 3), ('length', 40), ('events', 25)]


def width(fields):
    return sum(w for _, w in fields)


def pack(fields, values):
    word = 0
    for name, w in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << w), (name, value)
        word = (word << w) | value
    return word


def pack_array(fields, items):
    """Packs a list of structs, element 0 in the least significant bits."""
    w = width(fields)
    word = 0
    for index, item in enumerate(items):
        word |= pack(fields, item) << (index * w)
    return word


def bits(value, low, count=1):
    return (value >> low) & ((1 << count) - 1)


# GENERATORS
class Lfsr:
    TAPS = 0x8020_0003

    def __init__(self, seed, index):
        constant = (0x9E37_79B9 * (index + 1)) & 0xFFFF_FFFF
        state = (seed ^ constant) & 0xFFFF_FFFF
        self.state = state if state else constant

    def word(self):
        value = self.state
        state = self.state
        for _ in range(32):
            state = (state >> 1) ^ (self.TAPS if state & 1 else 0)
        self.state = state
        return value


class FieldGenerator:
    def __init__(self, seed, slot):
        self.lfsr = Lfsr(seed, 4 + slot)
        self.open = None
        self.comparators = None

    def restart(self, comparators):
        """Period start: no open instance, and the slot's comparators as references."""
        self.open = None
        self.comparators = comparators

    def word(self):
        r = self.lfsr.word()
        q = self.lfsr.word()
        used = min(bits(r, 0, 2) + 1, LANES)

        # Markers
        markers = []
        if bits(r, 20) and bits(r, 21):
            g0 = min(bits(r, 22, 2), LANES - 1)
            start = bits(r, 24)
            field = 0
            if bits(r, 25):
                field = FIELD['I2C_START'] if start else FIELD['SPI_CS_ABORT']
            markers.append({'valid': 1, 'frame_start': start, 'abort': 1 - start, 'field': field,
                            'pos': g0 * LANE_SPACING})
            if g0 < LANES - 1 and bits(r, 26):
                start = bits(r, 27)
                markers.append({'valid': 1, 'frame_start': start, 'abort': 1 - start,
                                'pos': (LANES - 1) * LANE_SPACING})
        pending = [m['pos'] for m in markers]

        # Lanes
        entry = bits(r, 28, 3)
        occurrence = bits(r, 31)
        lanes = []
        for lane in range(LANES):
            if lane >= used:
                lanes.append({})
                continue
            pos = lane * LANE_SPACING + bits(r, 14 + 2 * lane, 2)
            while pending and pending[0] <= pos:
                pending.pop(0)
                self.open = None
            if self.open is None:
                table_entry = entry
                reference = None
                instance_occurrence = occurrence
                comparator = self.comparators[bits(q, 2, 2)]
                if bits(q, 0, 2):
                    if comparator['index'] < 8:
                        table_entry = comparator['index']
                    reference = comparator['b'] if bits(q, 4) else comparator['a']
                if bits(q, 5):
                    instance_occurrence = comparator['occurrence']
                name, field_width, msb_first = INSTANCES[table_entry]
                self.open = {'field': FIELD[name], 'occurrence': instance_occurrence,
                             'width': field_width, 'msb_first': int(msb_first), 'count': 0,
                             'reference': reference}
            instance = self.open
            count = instance['count']
            weight = instance['width'] - 1 - count if instance['msb_first'] else count
            last = count == instance['width'] - 1
            bit_value = bits(r, 2 + lane)
            if instance['reference'] is not None:
                flip = bits(r, 2 + lane) & int(bits(q, 8 + 3 * lane, 3) == 7)
                bit_value = bits(instance['reference'], weight) ^ flip
            value = {'valid': 1, 'field': instance['field'], 'occurrence': instance['occurrence'],
                     'value': bit_value, 'weight': weight,
                     'width_m1': instance['width'] - 1, 'first': int(count == 0),
                     'last': int(last), 'msb_first': instance['msb_first'], 'pos': pos}
            instance['count'] = count + 1
            if last:
                self.open = None
            if bits(r, 5 + lane) and bits(r, 8 + lane) and bits(r, 11 + lane):
                value['err_valid'] = 1
                value['err_field'] = FIELD[ERRORS[2 * bits(r, 2 + lane) + occurrence]]
            lanes.append(value)
        if pending:
            self.open = None
        while len(markers) < NUM_MARKERS:
            markers.append({})
        return lanes, markers


class QualifierGenerator:
    def __init__(self, seed):
        self.lfsr = Lfsr(seed, 8)

    def word(self):
        r = self.lfsr.word()
        valid = []
        pos = []
        for q in range(NUM_QUALIFIERS):
            event = bits(r, 2 * q) | bits(r, 2 * q + 1)
            valid.append(event)
            pos.append(bits(r, 4 + 4 * q, 4) % SPC if event else 0)
        return valid, pos


def rotate_right(value, count):
    return ((value >> count) | (value << (32 - count))) & 0xFFFF_FFFF


def high_bit(x, limit):
    """H(n) of the test configuration table."""
    if bits(x, 22) and bits(x, 23) and bits(x, 24, 6) < limit:
        return 1 << bits(x, 24, 6)
    return 0


# DETERMINISTIC TEST CONFIGURATIONS
# Mask pairs (A, O) of sets 0 to 7, typed from the specification's tables
MASK_SETS = {
    'cmp_x0': [(0xFFFF_CF73, 0x0000_C101)] * 4 + [(0xFFFF_FF7F, 0x0001_0109)] * 4,
    'cmp_x1': [(0xFFFF_FFFF, 0)] * 8,
    'cmp_x2': [(0xFFFF_FFFF, 0)] * 8,
    'condition': [(0xFFFF_C3FB, 0x0000_03F1)] * 4 + [(0xFFFF_FCFB, 0x0000_00F1)] * 4,
    'branch': [(0xFFFF_CCF3, 0x0000_0001), (0xFFFF_DFF7, 0x0000_0001),
               (0xFFFF_EFFF, 0x0000_0001), (0xFFFF_FFFF, 0x0000_1001)] * 2,
    'counter': [(0xFFBF_F3FF, 0), (0xDFFF_F3FF, 0x00C0_0000)] * 4,
    'timer': [(0xFFBF_0FFF, 0), (0xDFFF_0FFF, 0x00C0_0000)] * 4,
    'holdoff': [(0xFF93_0FFF, 0), (0xDFF3_0FFF, 0x00E0_0000)] * 4,
}


def word_items():
    """The item of each configuration word, in the order the loader takes them."""
    items = ['cmp_x0', 'cmp_x1', 'cmp_x2'] * (NUM_SLOTS * NUM_COMPARATORS)
    items += ['condition'] * NUM_CONDITIONS + ['branch'] * (NUM_STATES * NUM_BRANCHES)
    items += ['counter'] * NUM_COUNTERS + ['timer'] * NUM_TIMERS + ['holdoff']
    assert len(items) == CONFIG_WORDS
    return items


def deterministic(words, period):
    """An odd period replaces each word X by (X & A) | O of set (period >> 1) mod 8."""
    if period % 2 == 0:
        return words
    mask_set = (period >> 1) % 8
    return [(x & MASK_SETS[item][mask_set][0]) | MASK_SETS[item][mask_set][1]
            for x, item in zip(words, word_items())]


def test_configuration(lfsr, period=0):
    """Takes the configuration words of one period.

    Returns the port values and the comparators of each slot, which the field
    generators use as references.
    """
    words = deterministic([lfsr.word() for _ in range(CONFIG_WORDS)], period)
    take = iter(words)

    comparators = []
    for _ in range(NUM_SLOTS * NUM_COMPARATORS):
        x0, x1, x2 = next(take), next(take), next(take)
        mask = CMP_MASKS[bits(x0, 12, 2)]
        kind = bits(x0, 2, 2)
        a = x1 & mask
        b = x2 & mask
        if kind < 2:
            for n in range(bits(x0, 14, 2)):
                b &= rotate_right(x2, 8 * (n + 1))
        elif bits(x0, 16) and a > b:
            a, b = b, a
        comparators.append({
            'enable': bits(x0, 0) | bits(x0, 1), 'kind': kind,
            'field': FIELD[CMP_FIELDS[bits(x0, 4, 4)]], 'occ_any': bits(x0, 8) | bits(x0, 18),
            'occurrence': bits(x0, 9) | (bits(x0, 10) & bits(x0, 17)) << 1,
            'format': bits(x0, 11), 'a': a, 'b': b, 'index': bits(x0, 4, 4)})

    conditions = []
    for _ in range(NUM_CONDITIONS):
        x = next(take)
        slot_and = 0
        for slot in range(NUM_SLOTS):
            slot_and |= (bits(x, 10 + slot) & bits(x, 14 + slot % 2)) << slot
        conditions.append({
            'enable': bits(x, 0) | bits(x, 1), 'top_and': bits(x, 2) & bits(x, 3),
            'slot_mask': bits(x, 4, 4) & ((1 << NUM_SLOTS) - 1), 'qual_mask': bits(x, 8, 2),
            'slot_and': slot_and, 'cmp_mask': bits(x, 16, 4 * NUM_SLOTS)})

    counts = [NUM_CONDITIONS, NUM_COUNTERS, NUM_TIMERS]
    branches = []
    for _ in range(NUM_STATES * NUM_BRANCHES):
        x = next(take)
        kind = bits(x, 2, 2) % 3
        window = bits(x, 8, 2) % 3
        action = bits(x, 12, 2) % 3
        branches.append({
            'enable': bits(x, 0) | bits(x, 1), 'kind': kind, 'index': bits(x, 4, 3) % counts[kind],
            'window': window, 'window_timer': bits(x, 10) % NUM_TIMERS, 'action': action,
            'target': bits(x, 16, 3) % NUM_STATES})

    counters = []
    for _ in range(NUM_COUNTERS):
        x = next(take)
        counters.append({'state': bits(x, 0, 3) % NUM_STATES, 'cond': bits(x, 4, 3) % NUM_CONDITIONS,
                         'limit': bits(x, 8, 4) + 1 + high_bit(x, 24)})

    timers = []
    for _ in range(NUM_TIMERS):
        x = next(take)
        timers.append({'state': bits(x, 0, 3) % NUM_STATES,
                       'length': SPC + bits(x, 8, 8) + high_bit(x, 39)})

    x = next(take)
    high = bits(x, 21)
    holdoff = {'by_events': bits(x, 0), 'cond': bits(x, 4, 3) % NUM_CONDITIONS,
               'length': SPC + bits(x, 8, 8) + (high_bit(x, 39) if high else 0),
               'events': bits(x, 16, 4) + 1 + (high_bit(x, 24) if high else 0)}

    ports = {
        'cmp_cfg_i': pack_array(CMP_T, comparators),
        'cond_cfg_i': pack_array(COND_T, conditions),
        'branch_cfg_i': pack_array(BRANCH_T, branches),
        'counter_cfg_i': pack_array(COUNTER_T, counters),
        'timer_cfg_i': pack_array(TIMER_T, timers),
        'holdoff_cfg_i': pack(HOLDOFF_T, holdoff),
    }
    per_slot = [comparators[s * NUM_COMPARATORS:(s + 1) * NUM_COMPARATORS]
                for s in range(NUM_SLOTS)]
    return ports, per_slot


# SESSION
class Session:
    """Clock-by-clock values of the tree and sequencer inputs during one TREE session.

    Clock 0 and 1 hold reset. Each period starts with CONFIG_WORDS clocks that load the
    next configuration while the pipeline drains, then a commit clock, after which the
    configuration and the epoch change. The first word of a period is on sample_i in the
    clock after the commit, on the sequencer's line tag 4 clocks later and at the tree 7
    clocks later (pipeline cycles 0, 4 and 7).
    """

    RESET_CLOCKS = 2
    LINE_DELAY = 4
    TREE_DELAY = 7

    def __init__(self, words=65536, seed=1):
        self.words = words
        self.seed = seed

    def periods(self):
        left = self.words
        while left > 0:
            yield min(left, PERIOD_WORDS)
            left -= PERIOD_WORDS

    def clocks(self):
        """Yields (inputs, word_index) per clock; word_index is set when a word is at the tree."""
        fields = [FieldGenerator(self.seed, s) for s in range(NUM_SLOTS)]
        qualifiers = QualifierGenerator(self.seed)
        configuration = Lfsr(self.seed, 9)

        idle = {'rst_ni': 1, 'test_i': 1, 'commit_i': 0, 'disarm_i': 0, 'single_shot_i': 0, 'slot_cfg_i': 0, 'tag_i': 0, 'line_tag_i': 0,
                'fe_lane_i': 0, 'fe_marker_i': 0, 'qual_valid_i': 0, 'qual_pos_i': 0,
                'epoch_i': 0, 'cmp_cfg_i': 0, 'cond_cfg_i': 0, 'branch_cfg_i': 0,
                'counter_cfg_i': 0, 'timer_cfg_i': 0, 'holdoff_cfg_i': 0}
        for _ in range(self.RESET_CLOCKS):
            yield dict(idle, rst_ni=0, test_i=0), None

        state = dict(idle)
        epoch = 0
        word_index = 0
        for period, period_words in enumerate(self.periods()):
            # Load and drain
            loaded, references = test_configuration(configuration, period)
            for _ in range(CONFIG_WORDS - 1):
                yield dict(state), None
            yield dict(state, commit_i=1), None
            epoch = (epoch + 1) & EPOCH_MASK
            state.update(loaded)
            state['epoch_i'] = epoch
            tag = pack(TAG_T, {'valid': 1, 'epoch': epoch})

            # Words of the period; line tag leads the tree input by 3 clocks
            for generator, slot_comparators in zip(fields, references):
                generator.restart(slot_comparators)
            for clock in range(period_words + self.TREE_DELAY):
                values = dict(state)
                line_word = clock - self.LINE_DELAY
                tree_word = clock - self.TREE_DELAY
                if 0 <= line_word < period_words:
                    values['line_tag_i'] = tag
                else:
                    values['line_tag_i'] = pack(TAG_T, {'epoch': epoch})
                values['tag_i'] = pack(TAG_T, {'epoch': epoch})
                index = None
                if 0 <= tree_word < period_words:
                    lanes = []
                    markers = []
                    for generator in fields:
                        slot_lanes, slot_markers = generator.word()
                        lanes += slot_lanes
                        markers += slot_markers
                    valid, pos = qualifiers.word()
                    values['tag_i'] = tag
                    values['fe_lane_i'] = pack_array(LANE_T, lanes)
                    values['fe_marker_i'] = pack_array(MARKER_T, markers)
                    values['qual_valid_i'] = valid[0] | (valid[1] << 1)
                    values['qual_pos_i'] = pos[0] | (pos[1] << 4)
                    index = word_index
                    word_index += 1
                yield values, index
            state['line_tag_i'] = pack(TAG_T, {'epoch': epoch})
            state['tag_i'] = pack(TAG_T, {'epoch': epoch})

        # Drain the last words out of the sequencer
        for _ in range(8):
            yield dict(state), None


PORT_WIDTHS = {
    'rst_ni': 1, 'test_i': 1,
    'cmp_cfg_i': width(CMP_T) * NUM_SLOTS * NUM_COMPARATORS,
    'cond_cfg_i': width(COND_T) * NUM_CONDITIONS, 'tag_i': 4,
    'fe_lane_i': width(LANE_T) * NUM_SLOTS * LANES,
    'fe_marker_i': width(MARKER_T) * NUM_SLOTS * NUM_MARKERS,
    'qual_valid_i': NUM_QUALIFIERS, 'qual_pos_i': 4 * NUM_QUALIFIERS, 'commit_i': 1,
    'disarm_i': 1, 'epoch_i': 3, 'single_shot_i': 1,
    'branch_cfg_i': width(BRANCH_T) * NUM_STATES * NUM_BRANCHES,
    'counter_cfg_i': width(COUNTER_T) * NUM_COUNTERS, 'timer_cfg_i': width(TIMER_T) * NUM_TIMERS,
    'holdoff_cfg_i': width(HOLDOFF_T), 'slot_cfg_i': 128 * NUM_SLOTS, 'line_tag_i': 4,
}


def stream_lines(session):
    """The words at the tree in the format of the testbench dump: a C line for each new
    configuration, a W line per word and nothing for the signature."""

    def hex_of(value, count):
        return format(value, f'0{(count + 3) // 4}x')

    config_ports = ['cmp_cfg_i', 'cond_cfg_i', 'branch_cfg_i', 'counter_cfg_i', 'timer_cfg_i',
                    'holdoff_cfg_i']
    last = None
    for values, word in session.clocks():
        if word is None:
            continue
        config = tuple(values[name] for name in config_ports)
        if config != last:
            yield 'C ' + ' '.join(hex_of(values[name], PORT_WIDTHS[name]) for name in config_ports)
            last = config
        yield 'W ' + ' '.join(hex_of(values[name], PORT_WIDTHS[name]) for name in
                              ('fe_lane_i', 'fe_marker_i', 'qual_valid_i', 'qual_pos_i', 'test_i'))
