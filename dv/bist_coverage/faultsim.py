"""Stuck-at fault coverage of the TREE self-test session on the tree and sequencer netlist."""

import argparse
import math
import random
import re
import sys
import time

import numba
import numpy as np
import kyupy
from kyupy import sim, verilog
from kyupy.techlib import TechLib

import patterns

# Yosys fine cells as kyupy primitives. A reset flop becomes a plain one behind a gate,
# which matches the async reset while rst_ni is a constant during the session.
YOSYS_CELLS = TechLib(r"""
$_BUF_    input(A)     output(Y) Y=BUF1(A) ;
$_NOT_    input(A)     output(Y) Y=INV1(A) ;
$_AND_    input(A,B)   output(Y) Y=AND2(A,B) ;
$_NAND_   input(A,B)   output(Y) Y=NAND2(A,B) ;
$_OR_     input(A,B)   output(Y) Y=OR2(A,B) ;
$_NOR_    input(A,B)   output(Y) Y=NOR2(A,B) ;
$_XOR_    input(A,B)   output(Y) Y=XOR2(A,B) ;
$_XNOR_   input(A,B)   output(Y) Y=XNOR2(A,B) ;
$_ANDNOT_ input(A,B)  output(Y) BN=INV1(B) Y=AND2(A,BN) ;
$_ORNOT_  input(A,B)   output(Y) BN=INV1(B) Y=OR2(A,BN) ;
$_MUX_    input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
$_DFF_P_  input(C,D)   output(Q) Q=DFF(D,C) ;
$_DFF_PN0_ input(C,R,D) output(Q) DR=AND2(D,R) Q=DFF(DR,C) ;
$_DFF_PN1_ input(C,R,D) output(Q) RN=INV1(R) DS=OR2(D,RN) Q=DFF(DS,C) ;
""")

UNIT_NAME = re.compile(r'(^|\\)u_(tree|seq)\.')
ONES = np.uint64(0xFFFF_FFFF_FFFF_FFFF)
OP_CODES = {name: int(np.int32(getattr(sim, name))) for name in (
    'BUF1', 'INV1', 'AND2', 'NAND2', 'OR2', 'NOR2', 'XOR2', 'XNOR2', 'MUX21')}
OP_BUF1, OP_INV1 = OP_CODES['BUF1'], OP_CODES['INV1']
OP_AND2, OP_NAND2 = OP_CODES['AND2'], OP_CODES['NAND2']
OP_OR2, OP_NOR2 = OP_CODES['OR2'], OP_CODES['NOR2']
OP_XOR2, OP_XNOR2 = OP_CODES['XOR2'], OP_CODES['XNOR2']
OP_MUX21 = OP_CODES['MUX21']

# Comparator outputs are 1 clock after the word's tree input, condition outputs 2 and
# sequencer outputs 4.
CMP_LATENCY = 1
TREE_LATENCY = 2
SEQ_LATENCY = 4
SAMPLE_TREE = 1
SAMPLE_SEQ = 2
SAMPLE_ALL = 4
SAMPLE_CMP = 8
LATENCY = {SAMPLE_CMP: CMP_LATENCY, SAMPLE_TREE: TREE_LATENCY, SAMPLE_SEQ: SEQ_LATENCY}
RECORD_WIDTH = 96


# SIMULATION KERNEL
@numba.njit(cache=True)
def simulate(table, val, pi_locs, pi_state, change_start, change_pi, change_value,
             ff_in, ff_out, and_mask, or_mask, first, last, sample, term_kind,
             term_xor, term_gate, term_gate_n, term_good, detect, record):
    nwords = val.shape[1]
    n_terms = term_kind.shape[0]
    ones = np.uint64(0xFFFF_FFFF_FFFF_FFFF)
    zero = np.uint64(0)
    BUF1, INV1, AND2, NAND2, OR2, NOR2, XOR2, XNOR2, MUX21 = (
        OP_BUF1, OP_INV1, OP_AND2, OP_NAND2, OP_OR2, OP_NOR2, OP_XOR2, OP_XNOR2, OP_MUX21)
    acc = np.zeros(nwords, dtype=np.uint64)
    for p in range(pi_locs.shape[0]):
        for w in range(nwords):
            val[pi_locs[p], w] = ones if pi_state[p] else zero
    for t in range(first, last):
        # Inputs of this clock
        for k in range(change_start[t], change_start[t + 1]):
            p = change_pi[k]
            pi_state[p] = change_value[k]
            for w in range(nwords):
                val[pi_locs[p], w] = ones if change_value[k] else zero

        # Combinational logic in level order
        for i in range(table.shape[0]):
            op = table[i, 0]
            o = table[i, 1]
            a = table[i, 2]
            b = table[i, 3]
            s = table[i, 4]
            if op == BUF1:
                for w in range(nwords):
                    val[o, w] = val[a, w]
            elif op == INV1:
                for w in range(nwords):
                    val[o, w] = ~val[a, w]
            elif op == AND2:
                for w in range(nwords):
                    val[o, w] = val[a, w] & val[b, w]
            elif op == NAND2:
                for w in range(nwords):
                    val[o, w] = ~(val[a, w] & val[b, w])
            elif op == OR2:
                for w in range(nwords):
                    val[o, w] = val[a, w] | val[b, w]
            elif op == NOR2:
                for w in range(nwords):
                    val[o, w] = ~(val[a, w] | val[b, w])
            elif op == XOR2:
                for w in range(nwords):
                    val[o, w] = val[a, w] ^ val[b, w]
            elif op == XNOR2:
                for w in range(nwords):
                    val[o, w] = ~(val[a, w] ^ val[b, w])
            elif op == MUX21:
                for w in range(nwords):
                    val[o, w] = (val[a, w] & ~val[s, w]) | (val[b, w] & val[s, w])
            else:
                raise ValueError('unknown primitive')
            f = table[i, 5]
            if f >= 0:
                for w in range(nwords):
                    val[o, w] = (val[o, w] & and_mask[f, w]) | or_mask[f, w]

        # Compare the signature inputs with the good machine
        if sample[t] != 0:
            for j in range(n_terms):
                if (term_kind[j] & sample[t]) == 0:
                    continue
                for w in range(nwords):
                    acc[w] = zero
                for x in range(term_xor.shape[1]):
                    if term_xor[j, x] >= 0:
                        for w in range(nwords):
                            acc[w] ^= val[term_xor[j, x], w]
                if term_gate[j] >= 0:
                    for w in range(nwords):
                        acc[w] &= val[term_gate[j], w]
                if term_gate_n[j] >= 0:
                    for w in range(nwords):
                        acc[w] &= ~val[term_gate_n[j], w]
                if record.shape[0] > 0:
                    record[t, j] = np.uint8(acc[0] & np.uint64(1))
                good = ones if term_good[t, j] else zero
                for w in range(nwords):
                    detect[w] |= acc[w] ^ good

        # Clock edge
        for k in range(ff_in.shape[0]):
            for w in range(nwords):
                val[ff_in[k], w] = val[ff_out[k], w]


# NETLIST
class Group:
    def __init__(self, ops, locs, ff_out, val, slots, and_mask, or_mask):
        # Storage locations and fault slot resolved per operation
        self.table = np.ascontiguousarray(np.stack(
            [ops[:, 0], locs[ops[:, 1]], locs[ops[:, 2]], locs[ops[:, 3]], locs[ops[:, 4]],
             slots[ops[:, 1]]], axis=1).astype(np.int32))
        self.ops = ops
        self.locs = locs
        self.ff_out = ff_out
        self.val = val
        self.slots = slots
        self.and_mask = and_mask
        self.or_mask = or_mask


class Netlist:
    def __init__(self, path):
        started = time.time()

        # kyupy skips a cell it does not know with a warning, which would silently drop
        # logic, so every loader warning stops the run.
        warnings = []
        kyupy.log.warn = warnings.append
        self.circuit = verilog.load(path, tlib=YOSYS_CELLS)
        self.circuit.resolve_tlib_cells(YOSYS_CELLS)
        if warnings:
            raise SystemExit('netlist not read cleanly: ' + '; '.join(warnings[:5]))
        # Fanout branches share the stem's value, and storage is reused along the
        # levels. A branch fault gets its own buffer when its group is set up.
        self.ops_model = sim.SimOps(self.circuit, strip_forks=True, c_reuse=True)
        model = self.ops_model
        self.ops = np.ascontiguousarray(model.ops[:, :6]).astype(np.int32)
        self.locs = model.c_locs.astype(np.int32)
        self.loc_count = int(model.c_len)
        self.zero_line = int(model.zero_idx)
        self.row_of = {int(out): row for row, out in enumerate(self.ops[:, 1])}
        bad = set(int(k) for k in np.unique(self.ops[:, 0])) - set(OP_CODES.values())
        if bad:
            raise SystemExit(f'netlist has primitives outside the kernel: {bad}')

        # Ports and flip-flops
        s_nodes = self.circuit.s_nodes
        io_count = len(self.circuit.io_nodes)
        self.inputs = {}
        self.outputs = {}
        for index, node in enumerate(self.circuit.io_nodes):
            if len(node.ins) == 0:
                self.inputs[node.name] = int(self.locs[model.ppi_offset + index])
            else:
                self.outputs[node.name] = int(self.locs[model.ppo_offset + index])
        flops = [i for i in range(io_count, len(s_nodes))]
        self.flop_of = {s_nodes[i]: n for n, i in enumerate(flops)}
        self.ff_in = np.array([self.locs[model.ppi_offset + i] for i in flops], dtype=np.int32)
        self.ff_out = np.array([self.locs[model.ppo_offset + i] for i in flops], dtype=np.int32)
        self.load_seconds = time.time() - started

    def terminals(self, line):
        """Cell pins that read a fanout branch, through any further forks."""
        reader = line.reader
        if reader.kind == '__fork__':
            found = []
            for out in reader.outs:
                if out is not None:
                    found += self.terminals(out)
            return found
        return [(reader, line.reader_pin, line.index)]

    def injectable(self, line):
        if line.driver.kind != '__fork__':
            return line.index in self.row_of
        for node, pin, _ in self.terminals(line):
            if node in self.flop_of:
                if pin != 0:
                    return False
            elif node.kind in ('output', 'input') or not node.outs or node.outs[0] is None:
                return False
            elif node.outs[0].index not in self.row_of:
                return False
        return True

    def prepare(self, faults):
        """Operations, storage and fault masks for one group of faulty machines."""
        nwords = max(1, (len(faults) + 63) // 64)
        lines = sorted(set(line for line, _ in faults))
        ops = self.ops.copy()
        ff_out = self.ff_out.copy()
        extra_locs = []
        inserts = []
        redirected = set()
        slot_line = []
        for line_index in lines:
            if line_index in self.row_of:
                slot_line.append((line_index, line_index))
                continue
            line = self.circuit.lines[line_index]
            pseudo = len(self.locs) + len(extra_locs)
            extra_locs.append(self.loc_count + len(extra_locs))
            before = len(ops)
            for node, pin, read_line in self.terminals(line):
                if (node, pin) in redirected:
                    raise SystemExit(f'two faults of one group reach {node.name} pin {pin}')
                redirected.add((node, pin))
                if node in self.flop_of:
                    ff_out[self.flop_of[node]] = extra_locs[-1]
                else:
                    row = self.row_of[node.outs[0].index]
                    if ops[row, 2 + pin] != read_line:
                        raise SystemExit(f'unexpected operand at {node.name} pin {pin}')
                    ops[row, 2 + pin] = pseudo
                    before = min(before, row)
            inserts.append((before, [OP_BUF1, pseudo, line_index, self.zero_line,
                                     self.zero_line, self.zero_line]))
            slot_line.append((line_index, pseudo))
        if inserts:
            positions = [before for before, _ in inserts]
            rows = np.array([row for _, row in inserts], dtype=np.int32)
            ops = np.insert(ops, positions, rows, axis=0)
        locs = np.concatenate([self.locs, np.array(extra_locs, dtype=np.int32)])
        slots = np.full(len(locs), -1, dtype=np.int32)
        and_mask = np.full((max(len(lines), 1), nwords), ONES, dtype=np.uint64)
        or_mask = np.zeros((max(len(lines), 1), nwords), dtype=np.uint64)
        slot_of = {}
        for n, (line_index, target) in enumerate(slot_line):
            slots[target] = n
            slot_of[line_index] = n
        for bit, (line_index, value) in enumerate(faults):
            word, shift = divmod(bit, 64)
            if value:
                or_mask[slot_of[line_index], word] |= np.uint64(1) << np.uint64(shift)
            else:
                and_mask[slot_of[line_index], word] &= ~(np.uint64(1) << np.uint64(shift))
        val = np.zeros((self.loc_count + len(extra_locs), nwords), dtype=np.uint64)
        return Group(np.ascontiguousarray(ops), locs, ff_out, val, slots, and_mask, or_mask)

    def stats(self):
        kinds = {}
        for node in self.circuit.nodes:
            if node.kind != '__fork__' and node.kind not in ('input', 'output'):
                kinds[node.kind] = kinds.get(node.kind, 0) + 1
        return kinds

    # FAULTS
    def faults(self):
        """Collapsed stuck-at faults on the lines of the two units.

        Returns a list of classes, each a list of (line, value) with the representative first.
        """
        circuit = self.circuit

        def in_unit(node):
            return node is not None and UNIT_NAME.search(node.name) is not None

        sites = []
        for line in circuit.lines:
            if line is None or not self.injectable(line):
                continue
            driver, reader = line.driver, line.reader
            if in_unit(driver) or in_unit(reader):
                sites.append(line)
            elif driver.kind == 'input' and reader.kind == '__fork__':
                readers = [out.reader for out in reader.outs if out is not None]
                if readers and all(in_unit(r) for r in readers):
                    sites.append(line)
        site_set = set(line.index for line in sites)

        parent = {}

        def find(item):
            while parent.get(item, item) != item:
                parent[item] = parent.get(parent[item], parent[item])
                item = parent[item]
            return item

        def union(a, b):
            if a[0] not in site_set or b[0] not in site_set:
                return
            ra, rb = find(a), find(b)
            if ra != rb:
                parent[rb] = ra

        # Equivalence rules: a fanout-free wire, buffer and inverter, and the
        # controlling value of AND, NAND, OR and NOR inputs.
        controlling = {'AND': (0, 0), 'NAND': (0, 1), 'OR': (1, 1), 'NOR': (1, 0)}
        for node in circuit.nodes:
            outs = [line for line in node.outs if line is not None]
            ins = [line for line in node.ins if line is not None]
            kind = node.kind.upper()
            if kind == '__FORK__':
                if len(outs) == 1 and ins:
                    for v in (0, 1):
                        union((ins[0].index, v), (outs[0].index, v))
                continue
            if len(outs) != 1 or 'DFF' in kind:
                continue
            out = outs[0].index
            base = kind.rstrip('0123456789')
            if base == 'BUF':
                for v in (0, 1):
                    union((out, v), (ins[0].index, v))
            elif base == 'INV':
                for v in (0, 1):
                    union((out, 1 - v), (ins[0].index, v))
            elif base in controlling:
                in_value, out_value = controlling[base]
                for line in ins:
                    union((out, out_value), (line.index, in_value))

        # A tie net stuck at its own value is no fault at all.
        def constant(line):
            while line.driver.kind == '__fork__':
                line = line.driver.ins[0]
            kind = line.driver.kind
            return {'__const0__': 0, '__const1__': 1}.get(kind)

        classes = {}
        for line in sites:
            for v in (0, 1):
                if constant(line) == v:
                    continue
                classes.setdefault(find((line.index, v)), []).append((line.index, v))
        result = []
        for members in classes.values():
            result.append(sorted(members))
        result.sort()
        return result, len(sites)

    def block(self, line_index):
        """Unit and instance path of the cell at a fault, indices dropped."""
        line = self.circuit.lines[line_index]
        node = line.reader if line.driver.kind == '__fork__' else line.driver
        if node.kind == '__fork__' or not UNIT_NAME.search(node.name):
            node = line.driver if node is line.reader else line.reader
        path = []
        for part in node.name.split('.'):
            part = part.rsplit('\\', 1)[-1]
            match = re.fullmatch(r'((?:u|g)_\w+?)(\[\d+\])?', part)
            if match:
                path.append(match.group(1))
        return '.'.join(path) if path else '?'

    def describe(self, line_index, value):
        line = self.circuit.lines[line_index]
        driver, reader = line.driver, line.reader
        if driver.kind == '__fork__':
            return f'SA{value} net {driver.name} at {reader.kind} {reader.name} pin {line.reader_pin}'
        if reader.kind == '__fork__':
            return f'SA{value} net {reader.name} (stem)'
        return f'SA{value} {driver.kind} {driver.name} to {reader.kind} {reader.name}'


# STIMULUS
def port_bits(netlist, name, count):
    if count == 1 and name in netlist.inputs:
        return [netlist.inputs[name]]
    return [netlist.inputs.get(f'{name}[{i}]', -1) for i in range(count)]


class Stimulus:
    def __init__(self, netlist, words, seed):
        self.session = patterns.Session(words=words, seed=seed)
        bit_locs = []
        layout = []
        for name, count in patterns.PORT_WIDTHS.items():
            locs = port_bits(netlist, name, count)
            layout.append((name, len(bit_locs), count))
            bit_locs += locs
        known = set(bit_locs)
        extra = [loc for name, loc in netlist.inputs.items() if loc not in known and name != 'clk_i']
        if extra:
            raise SystemExit(f'netlist inputs without stimulus: {extra[:8]}')

        # Bits optimized away leave -1; they keep a slot so that the layout holds.
        used = [i for i, loc in enumerate(bit_locs) if loc >= 0]
        self.pi_locs = np.array([bit_locs[i] for i in used], dtype=np.int32)
        position = {i: n for n, i in enumerate(used)}

        changes_start = [0]
        changes_pi = []
        changes_value = []
        self.word_clock = []
        previous = {}
        clock = 0
        for values, word in self.session.clocks():
            for name, offset, count in layout:
                value = values[name]
                if previous.get(name) == value:
                    continue
                old = previous.get(name, 0)
                diff = value ^ old
                while diff:
                    low = diff & -diff
                    bit = low.bit_length() - 1
                    index = offset + bit
                    if index in position:
                        changes_pi.append(position[index])
                        changes_value.append(1 if value & low else 0)
                    diff ^= low
                previous[name] = value
            changes_start.append(len(changes_pi))
            if word is not None:
                self.word_clock.append(clock)
            clock += 1
        self.clocks = clock
        self.change_start = np.array(changes_start, dtype=np.int64)
        self.change_pi = np.array(changes_pi, dtype=np.int32)
        self.change_value = np.array(changes_value, dtype=np.uint8)

    def pi_state_at(self, clock):
        state = np.zeros(len(self.pi_locs), dtype=np.uint8)
        apply_changes(state, self.change_pi, self.change_value, 0, self.change_start[clock])
        return state

    def rows(self, clocks):
        """Input values of the first clocks, one row per clock."""
        state = np.zeros(len(self.pi_locs), dtype=np.uint8)
        rows = np.zeros((clocks, len(self.pi_locs)), dtype=np.uint8)
        for clock in range(clocks):
            apply_changes(state, self.change_pi, self.change_value, self.change_start[clock],
                          self.change_start[clock + 1])
            rows[clock] = state
        return rows


@numba.njit(cache=True)
def apply_changes(state, change_pi, change_value, first, last):
    for k in range(first, last):
        state[change_pi[k]] = change_value[k]


# SIGNATURE TERMS
def signature_terms(netlist):
    """Bit terms of the record MISR input per word: (kind, xor list, gate, gate_n, V bit)."""
    out = netlist.outputs

    def po(name, bit=None):
        key = name if bit is None else f'{name}[{bit}]'
        if key not in out:
            raise SystemExit(f'netlist output missing: {key}')
        return out[key]

    terms = []
    arm = [po('arm_state_o', b) for b in range(2)]
    trigger = po('trigger_o')
    rearm = po('rearm_o')
    terms += [(SAMPLE_SEQ, [arm[0]], -1, -1, 0), (SAMPLE_SEQ, [arm[1]], -1, -1, 1)]
    terms += [(SAMPLE_SEQ, [po('state_o', b)], arm[0], arm[1], 2 + b) for b in range(3)]
    terms += [(SAMPLE_SEQ, [trigger], -1, -1, 5)]
    terms += [(SAMPLE_SEQ, [po('trig_pos_o', b)], trigger, -1, 6 + b) for b in range(4)]
    terms += [(SAMPLE_SEQ, [po('trig_state_o', b)], trigger, -1, 10 + b) for b in range(3)]
    terms += [(SAMPLE_SEQ, [po('trig_source_o', b)], trigger, -1, 13 + b) for b in range(3)]
    terms += [(SAMPLE_SEQ, [po('trig_field_o', b)], trigger, -1, 16 + b) for b in range(6)]
    terms += [(SAMPLE_SEQ, [rearm], -1, -1, 22)]
    terms += [(SAMPLE_SEQ, [po('rearm_pos_o', b)], rearm, -1, 23 + b) for b in range(4)]
    terms += [(SAMPLE_SEQ, [po('step_overrun_o')], -1, -1, 27)]
    spc = patterns.SPC
    for p in range(spc):
        fires = [po('fire_o', c * spc + p) for c in range(patterns.NUM_CONDITIONS)]
        terms.append((SAMPLE_TREE, fires, -1, -1, 28 + p))
    cells = [c * spc + p for c in range(patterns.NUM_CONDITIONS) for p in range(spc)]
    for b in range(3):
        terms.append((SAMPLE_TREE, [po('source_o', 3 * cell + b) for cell in cells], -1, -1, 44 + b))
    for b in range(6):
        terms.append((SAMPLE_TREE, [po('field_o', 6 * cell + b) for cell in cells], -1, -1, 47 + b))
    comparators = patterns.NUM_SLOTS * patterns.NUM_COMPARATORS
    for p in range(spc):
        events = [po('cmp_event_o', u * spc + p) for u in range(comparators)]
        terms.append((SAMPLE_CMP, events, -1, -1, 53 + p))
    for p in range(spc):
        levels = [po('cmp_level_o', u * spc + p) for u in range(comparators)]
        terms.append((SAMPLE_CMP, levels, -1, -1, 69 + p))

    # Word valid at both outputs, watched in the good machine only
    terms.append((SAMPLE_ALL, [po('tree_tag_o', 3)], -1, -1, -1))
    terms.append((SAMPLE_ALL, [po('tag_o', 3)], -1, -1, -1))
    return terms


def term_arrays(terms):
    width = max(len(t[1]) for t in terms)
    kind = np.array([t[0] for t in terms], dtype=np.int32)
    xor = np.full((len(terms), width), -1, dtype=np.int32)
    for j, t in enumerate(terms):
        xor[j, :len(t[1])] = t[1]
    gate = np.array([t[2] for t in terms], dtype=np.int32)
    gate_n = np.array([t[3] for t in terms], dtype=np.int32)
    return kind, xor, gate, gate_n


def misr_signature(vectors):
    top = RECORD_WIDTH - 1
    mask = (1 << RECORD_WIDTH) - 1
    state = 0
    for v in vectors:
        state = ((state << 1) ^ (0x1B if state >> top else 0) ^ v) & mask
    signature = 0
    for i in range(top, -1, -1):
        bit = (state >> i) & 1
        top = signature >> 31
        signature = (((signature << 1) | bit) ^ (0x04C1_1DB7 if top else 0)) & 0xFFFF_FFFF
    return state, signature


# RUNNER
class Runner:
    def __init__(self, netlist, stimulus):
        self.netlist = netlist
        self.stimulus = stimulus
        self.terms = signature_terms(netlist)
        self.kind, self.xor, self.gate, self.gate_n = term_arrays(self.terms)
        clocks = stimulus.clocks
        self.sample = np.zeros(clocks, dtype=np.int32)
        for clock in stimulus.word_clock:
            self.sample[clock + TREE_LATENCY] |= SAMPLE_TREE
            self.sample[clock + SEQ_LATENCY] |= SAMPLE_SEQ
            self.sample[clock + CMP_LATENCY] |= SAMPLE_CMP
        self.good = np.zeros((clocks, len(self.terms)), dtype=np.uint8)

    def run(self, group, first, last, pi_state, record=None):
        st = self.stimulus
        detect = np.zeros(group.val.shape[1], dtype=np.uint64)
        if record is None:
            record = np.zeros((0, 0), dtype=np.uint8)
        sample = self.sample if record.shape[0] == 0 else self.sample | SAMPLE_ALL
        simulate(group.table, group.val, st.pi_locs, pi_state, st.change_start,
                 st.change_pi, st.change_value, self.netlist.ff_in, group.ff_out,
                 group.and_mask, group.or_mask, first, last, sample, self.kind, self.xor,
                 self.gate, self.gate_n, self.good, detect, record)
        return detect

    def good_machine(self):
        group = self.netlist.prepare([])
        record = np.zeros(self.good.shape, dtype=np.uint8)
        pi_state = np.zeros(len(self.stimulus.pi_locs), dtype=np.uint8)
        self.run(group, 0, self.stimulus.clocks, pi_state, record)
        self.good[:] = record
        vectors = []
        for clock in self.stimulus.word_clock:
            v = 0
            for j, term in enumerate(self.terms):
                if term[0] == SAMPLE_ALL:
                    continue
                sample_clock = clock + LATENCY[term[0]]
                v |= int(record[sample_clock, j]) << term[4]
            vectors.append(v)
        return vectors


def cross_check(netlist, pi_locs, pi_rows, faults):
    """Runs faults one by one in kyupy's LogicSim2V and compares the flop states with the kernel."""
    from kyupy import logic
    from kyupy.logic_sim import LogicSim2V

    model = netlist.ops_model
    reference = LogicSim2V(netlist.circuit, sims=1)
    loc_to_s = {}
    for index in range(len(netlist.circuit.io_nodes)):
        loc_to_s[int(netlist.locs[model.ppi_offset + index])] = index
    pi_s = np.array([loc_to_s[int(loc)] for loc in pi_locs])
    flop_s = np.arange(len(netlist.circuit.io_nodes), len(netlist.circuit.s_nodes))

    # Kernel, every fault in its own machine
    group = netlist.prepare(faults)
    nwords = group.val.shape[1]
    clocks = len(pi_rows)
    change_start = np.arange(0, (clocks + 1) * len(pi_locs), len(pi_locs), dtype=np.int64)
    change_pi = np.tile(np.arange(len(pi_locs), dtype=np.int32), clocks)
    change_value = np.ascontiguousarray(pi_rows, dtype=np.uint8).reshape(-1)
    empty_terms = np.zeros(0, dtype=np.int32)
    simulate(group.table, group.val, np.asarray(pi_locs, dtype=np.int32),
             np.zeros(len(pi_locs), dtype=np.uint8), change_start, change_pi, change_value,
             netlist.ff_in, group.ff_out, group.and_mask, group.or_mask, 0, clocks,
             np.zeros(clocks, dtype=np.int32), empty_terms, np.zeros((0, 1), dtype=np.int32),
             empty_terms, empty_terms, np.zeros((clocks, 0), dtype=np.uint8),
             np.zeros(nwords, dtype=np.uint64), np.zeros((0, 0), dtype=np.uint8))
    val = group.val
    kernel = np.unpackbits(val[netlist.ff_in].view(np.uint8), axis=1, bitorder='little')

    mismatches = 0
    for bit, (line, value) in enumerate(faults):
        reference.s_assign[:, 0] = logic.ZERO
        for clock in range(clocks):
            reference.s_assign[pi_s, 0] = np.where(pi_rows[clock] != 0, logic.ONE, logic.ZERO)
            reference.s_to_c()
            reference.c_prop(fault_line=line, fault_model=value)
            reference.c_to_s()
            reference.s_assign[flop_s, 0] = reference.s_result[flop_s, 0]
        expected = (reference.s_result[flop_s, 0] == logic.ONE).astype(np.uint8)
        mismatches += int(np.count_nonzero(expected != kernel[:, bit]))
    return mismatches


def windows(clocks, first_length):
    start, length = 0, first_length
    while start < clocks:
        stop = min(clocks, start + length)
        yield start, stop
        start, length = stop, length * 2


def fault_simulation(runner, classes, group_words, first_window, log):
    """Fault dropping: a fault leaves at the first word whose signature input differs."""
    netlist = runner.netlist
    clocks = runner.stimulus.clocks
    flop_count = len(netlist.ff_in)
    pending = list(range(len(classes)))
    states = np.zeros((len(classes), (flop_count + 7) // 8), dtype=np.uint8)
    detected_at = {}
    profile = []
    group_size = group_words * 64
    for first, last in windows(clocks, first_window):
        if not pending:
            break
        started = time.time()
        pi_state = runner.stimulus.pi_state_at(first)
        survivors = []
        for offset in range(0, len(pending), group_size):
            members = pending[offset:offset + group_size]
            nwords = (len(members) + 63) // 64
            faults = [classes[m][0] for m in members]
            group = runner.netlist.prepare(faults)
            val = group.val

            # Flop state of each fault from the previous window
            if first > 0:
                packed = states[members]
                unpacked = np.unpackbits(packed, axis=1, count=flop_count, bitorder='little')
                machines = np.zeros((flop_count, nwords * 64), dtype=np.uint8)
                machines[:, :len(members)] = unpacked.T
                words = np.packbits(machines, axis=1, bitorder='little').view(np.uint64)
                val[netlist.ff_in] = words
            detect = runner.run(group, first, last, pi_state.copy())
            hits = np.unpackbits(detect.view(np.uint8), bitorder='little')[:len(members)]

            # Keep the state of the faults that go on
            final = val[netlist.ff_in]
            flags = np.unpackbits(final.view(np.uint8), axis=1, bitorder='little')
            for bit, m in enumerate(members):
                if hits[bit]:
                    detected_at[m] = last
                else:
                    survivors.append(m)
                    states[m] = np.packbits(flags[:, bit], bitorder='little')
        seconds = time.time() - started
        log(f'clocks {first}-{last}: {len(pending) - len(survivors)} detected, '
            f'{len(survivors)} left, {seconds:.1f} s')
        profile.append((first, last, len(pending), seconds))
        pending = survivors
    return detected_at, pending, profile


def parallel_fault_simulation(runner, classes, group_words, first_window, jobs, log):
    """Splits the faults over forked workers, each with fault dropping of its own."""
    if jobs <= 1 or len(classes) <= group_words * 64:
        started = time.process_time()
        detected_at, pending, _ = fault_simulation(runner, classes, group_words, first_window, log)
        return detected_at, pending, time.process_time() - started
    import multiprocessing
    parts = [list(range(j, len(classes), jobs)) for j in range(jobs)]
    context = multiprocessing.get_context('fork')
    queue = context.Queue()

    def worker(index, members):
        started = time.process_time()
        subset = [classes[m] for m in members]
        found, left, _ = fault_simulation(runner, subset, group_words, first_window,
                                          lambda text: log(f'job {index}: {text}'))
        queue.put((index, {members[k]: v for k, v in found.items()},
                   [members[k] for k in left], time.process_time() - started))

    processes = [context.Process(target=worker, args=(j, part)) for j, part in enumerate(parts)]
    for process in processes:
        process.start()
    detected_at = {}
    pending = []
    cpu_seconds = 0.0
    for _ in processes:
        _, found, left, cpu = queue.get()
        detected_at.update(found)
        pending += left
        cpu_seconds += cpu
    for process in processes:
        process.join()
        if process.exitcode != 0:
            raise SystemExit(f'fault simulation worker failed with exit code {process.exitcode}')
    return detected_at, sorted(pending), cpu_seconds


def wilson(hits, total, z=1.96):
    if total == 0:
        return 0.0, 0.0
    p = hits / total
    centre = (p + z * z / (2 * total)) / (1 + z * z / total)
    half = z * math.sqrt(p * (1 - p) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    return centre - half, centre + half


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('netlist')
    parser.add_argument('--words', type=int, default=65536)
    parser.add_argument('--seed', type=lambda s: int(s, 0), default=1)
    parser.add_argument('--sample', type=int, default=0, help='simulate a random sample of faults')
    parser.add_argument('--sample-seed', type=int, default=1)
    parser.add_argument('--group-words', type=int, default=32)
    parser.add_argument('--first-window', type=int, default=512)
    parser.add_argument('--target', type=float, default=90.0)
    parser.add_argument('--jobs', type=int, default=1, help='forked fault simulation workers')
    parser.add_argument('--stream', help='tree and sequencer inputs dumped by tb_stream')
    parser.add_argument('--check-faults', type=int, default=4)
    parser.add_argument('--check-clocks', type=int, default=112)
    args = parser.parse_args()
    numba.set_num_threads(1)

    def log(text):
        print(text, flush=True)

    netlist = Netlist(args.netlist)
    log(f'netlist: {len(netlist.circuit.nodes)} nodes, {len(netlist.ops)} primitives, '
        f'{len(netlist.ff_in)} flip-flops, loaded in {netlist.load_seconds:.0f} s')
    log('cells: ' + ', '.join(f'{k} {v}' for k, v in sorted(netlist.stats().items())))

    stimulus = Stimulus(netlist, args.words, args.seed)
    log(f'session: {args.words} words, seed {args.seed:#010x}, {stimulus.clocks} clocks')

    rtl_signature = None
    if args.stream:
        rtl_signature = compare_stream(args.stream, stimulus.session, log)
        if rtl_signature is False:
            return 1

    runner = Runner(netlist, stimulus)
    started = time.time()
    vectors = runner.good_machine()
    good_seconds = time.time() - started
    state, signature = misr_signature(vectors)
    check_latency(runner, log)
    states = {}
    for v in vectors:
        key = (v & 3, (v >> 2) & 7)
        states[key] = states.get(key, 0) + 1
    log(f'good machine activity: {sum(1 for v in vectors if (v >> 28) & 0xFFFF)} words with a fire, '
        f'{sum(1 for v in vectors if v >> 5 & 1)} triggers, '
        f'{sum(1 for v in vectors if v >> 22 & 1)} re-arms, '
        f'{sum(1 for v in vectors if v >> 27 & 1)} step overruns, '
        f'{len(states)} arm and sequencer states seen')
    log(f'good machine: {good_seconds:.1f} s, record MISR {state:#026x}, '
        f'BIST_SIG_REC {signature:#010x}')
    if rtl_signature is not None:
        if rtl_signature != signature:
            log(f'FAIL: the RTL session signs {rtl_signature:#010x}, the netlist {signature:#010x}')
            return 1
        log('good machine: signature equals the RTL session')

    classes, site_count = netlist.faults()
    total_faults = sum(len(c) for c in classes)
    log(f'faults: {total_faults} stuck-at on {site_count} lines, {len(classes)} after collapsing')

    # Kernel against kyupy's own simulator on the first clocks of the session
    draw = random.Random(args.sample_seed)
    probe = [classes[i][0] for i in draw.sample(range(len(classes)), min(args.check_faults, len(classes)))]
    started = time.time()
    mismatches = cross_check(netlist, stimulus.pi_locs, stimulus.rows(args.check_clocks), probe)
    log(f'kernel check: {len(probe)} faults over {args.check_clocks} clocks against LogicSim2V, '
        f'{mismatches} flop mismatches, {time.time() - started:.0f} s')
    if mismatches:
        log('FAIL: the fault simulation kernel disagrees with kyupy')
        return 1

    chosen = list(range(len(classes)))
    if args.sample and args.sample < len(classes):
        chosen = sorted(random.Random(args.sample_seed).sample(chosen, args.sample))
        log(f'sample: {len(chosen)} collapsed faults drawn uniformly (seed {args.sample_seed})')
    simulated = [classes[i] for i in chosen]
    started = time.time()
    detected_at, undetected, cpu_seconds = parallel_fault_simulation(
        runner, simulated, args.group_words, args.first_window, args.jobs, log)
    seconds = time.time() - started
    log(f'fault simulation: {seconds:.0f} s with {args.jobs} jobs, {cpu_seconds:.0f} CPU s')
    if len(chosen) < len(classes):
        # Each window costs in proportion to the faults that enter it.
        scale = len(classes) / len(chosen)
        log(f'full run estimate: {cpu_seconds * scale / 3600:.1f} h on one core for '
            f'{len(classes)} collapsed faults, from this sample')

    for m in undetected:
        line, value = simulated[m][0]
        log(f'undetected: {netlist.describe(line, value)} (class of {len(simulated[m])})')
    blocks = {}
    for m, members in enumerate(simulated):
        entry = blocks.setdefault(netlist.block(members[0][0]), [0, 0])
        entry[0] += 1 if m in detected_at else 0
        entry[1] += 1
    for name, (found, count) in sorted(blocks.items()):
        log(f'block {name}: {found}/{count} detected ({100.0 * found / count:.1f}%)')
    hits = len(detected_at)
    total = len(simulated)
    coverage = 100.0 * hits / total
    weighted = sum(len(simulated[m]) for m in detected_at)
    weighted_total = sum(len(c) for c in simulated)
    if len(chosen) < len(classes):
        low, high = wilson(hits, total)
        log(f'coverage (sample of {total} of {len(classes)} collapsed faults): {coverage:.2f}% '
            f'({hits}/{total}), 95% interval {100 * low:.2f}% to {100 * high:.2f}%')
    else:
        log(f'coverage: {coverage:.2f}% of collapsed faults ({hits}/{total}), '
            f'{100.0 * weighted / weighted_total:.2f}% of uncollapsed ({weighted}/{weighted_total})')
    if coverage < args.target:
        log(f'FAIL: coverage below {args.target}%')
        return 1
    log('PASS')
    return 0


def compare_stream(path, session, log):
    """Compares the testbench dump of an RTL session with the stimulus, word by word."""
    with open(path) as dump:
        rtl = [line.rstrip('\n') for line in dump]
    if not rtl or not rtl[-1].startswith('S '):
        log('FAIL: RTL stream has no signature, the session did not end')
        return False
    signature = int(rtl.pop()[2:], 16)
    expected = list(patterns.stream_lines(session))
    words = sum(1 for line in expected if line.startswith('W'))
    for index, (seen, wanted) in enumerate(zip(rtl, expected)):
        if seen != wanted:
            log(f'FAIL: RTL stream differs at line {index + 1}:\n  rtl    {seen[:160]}\n'
                f'  python {wanted[:160]}')
            return False
    if len(rtl) != len(expected):
        log(f'FAIL: RTL stream has {len(rtl)} lines, the stimulus {len(expected)}')
        return False
    log(f'RTL stream: {words} words and {len(expected) - words} configurations equal the stimulus')
    if session.words != 65536 or session.seed != 1:
        return None
    return signature


def check_latency(runner, log):
    """The good machine must show each word at the tree and sequencer outputs where expected."""
    words = np.array(runner.stimulus.word_clock)
    for column, latency, name in ((-2, TREE_LATENCY, 'tree'), (-1, SEQ_LATENCY, 'sequencer')):
        seen = np.flatnonzero(runner.good[:, column])
        expected = words + latency
        if len(seen) != len(expected) or np.any(seen != expected):
            offsets = sorted(set((seen[:len(words)] - words[:len(seen)]).tolist()))[:5]
            raise SystemExit(f'{name} output: {len(seen)} valid words for {len(words)} inputs, '
                             f'offsets {offsets}; the signature would sample the wrong clocks')
    log(f'good machine: every word valid at the tree output after {TREE_LATENCY} clocks '
        f'and at the sequencer output after {SEQ_LATENCY}')


if __name__ == '__main__':
    sys.exit(main())
