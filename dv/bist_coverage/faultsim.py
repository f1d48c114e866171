"""Stuck-at fault coverage of the TREE self-test session on the tree and sequencer netlist."""

import argparse
import math
import os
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

# Condition outputs are 2 clocks after the word's tree input, and the sequencer outputs
# and the record MISR step 4.
TREE_LATENCY = 2
SEQ_LATENCY = 4
SAMPLE_RECORD = 1
SAMPLE_ALL = 4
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


# EVENT-DRIVEN KERNEL
# A row of the operation table: primitive, inputs a, b and s, output, level.
ROW_KIND, ROW_A, ROW_B, ROW_S, ROW_OUT, ROW_LEVEL = range(6)


@numba.njit(cache=True)
def good_values(table, pi_locs, change_start, change_pi, change_value, ff_q, ff_d, loc_count,
                clocks):
    """Every location of the good machine at every clock, one bit per location."""
    good = np.zeros((clocks, (loc_count + 63) // 64), dtype=np.uint64)
    one = np.uint64(1)
    pi_state = np.zeros(pi_locs.shape[0], dtype=np.uint8)
    for t in range(clocks):
        row = good[t]
        for k in range(change_start[t], change_start[t + 1]):
            pi_state[change_pi[k]] = change_value[k]
        for p in range(pi_locs.shape[0]):
            if pi_state[p]:
                x = pi_locs[p]
                row[x >> 6] |= one << np.uint64(x & 63)
        if t > 0:
            previous = good[t - 1]
            for k in range(ff_q.shape[0]):
                x = ff_d[k]
                if (previous[x >> 6] >> np.uint64(x & 63)) & one:
                    x = ff_q[k]
                    row[x >> 6] |= one << np.uint64(x & 63)
        for r in range(table.shape[0]):
            op = table[r, ROW_KIND]
            x = table[r, ROW_A]
            a = (row[x >> 6] >> np.uint64(x & 63)) & one
            x = table[r, ROW_B]
            b = (row[x >> 6] >> np.uint64(x & 63)) & one
            if op == OP_BUF1:
                v = a
            elif op == OP_INV1:
                v = a ^ one
            elif op == OP_AND2:
                v = a & b
            elif op == OP_NAND2:
                v = (a & b) ^ one
            elif op == OP_OR2:
                v = a | b
            elif op == OP_NOR2:
                v = (a | b) ^ one
            elif op == OP_XOR2:
                v = a ^ b
            elif op == OP_XNOR2:
                v = a ^ b ^ one
            elif op == OP_MUX21:
                x = table[r, ROW_S]
                v = b if (row[x >> 6] >> np.uint64(x & 63)) & one else a
            else:
                raise ValueError('unknown primitive')
            if v:
                x = table[r, ROW_OUT]
                row[x >> 6] |= one << np.uint64(x & 63)
    return good


@numba.njit(cache=True, inline='always')
def _word(row, diff, mark, x):
    """Faulty values of the 64 machines at one location."""
    zero = np.uint64(0)
    one = np.uint64(1)
    shift = np.uint64(x & 63)
    v = zero - ((row[x >> 6] >> shift) & one)
    if (mark[x >> 6] >> shift) & one:
        v ^= diff[x]
    return v


@numba.njit(cache=True, inline='always')
def _push(r, table, level_start, bucket, bucket_count, scheduled):
    if scheduled[r] == 0:
        scheduled[r] = 1
        lv = table[r, ROW_LEVEL]
        bucket[level_start[lv] + bucket_count[lv]] = r
        bucket_count[lv] += 1
        return lv
    return -1


@numba.njit(cache=True)
def run_group(first, last, good, table, level_start, fan_start, fan_rows, cap_start, cap_flops,
              obs_start, obs_terms, ff_q, ff_d, row_fault, slot_of, and_mask, or_mask, slot_loc,
              site_rows, site_flops, flop_slot, state_flop, state_diff, nstate, sample, t_kind,
              t_xor, t_gate, t_gate_n, t_good, alive, detected_at, diff, mark, scheduled,
              bucket, bucket_count, touched, cap_list, term_dirty, dirty_list, new_flop,
              new_diff, stats):
    """Runs 64 faulty machines from first to last as differences from the good machine.

    Only gates with a differing input or a fault site are evaluated, in level order. A
    location's difference is valid where its bit in mark is set. Returns the number of
    flip-flops left with a difference (in state_flop and state_diff) and the live faults.
    """
    zero = np.uint64(0)
    one = np.uint64(1)
    levels = level_start.shape[0] - 1
    for t in range(first, last):
        if alive == zero:
            break
        row = good[t]

        # Without a flip-flop difference, a clock in which no fault site differs from its
        # stuck value leaves every machine equal to the good one.
        if nstate == 0:
            excited = zero
            for p in range(slot_loc.shape[0]):
                x = slot_loc[p]
                if (row[x >> 6] >> np.uint64(x & 63)) & one:
                    excited |= ~and_mask[p]
                else:
                    excited |= or_mask[p]
            if (excited & alive) == zero:
                continue
        count = 0
        ncap = 0
        ndirty = 0
        low = levels
        high = -1
        stats[1] += 1
        stats[2] += nstate

        # Flip-flop differences and fault sites
        for k in range(nstate):
            x = ff_q[state_flop[k]]
            diff[x] = state_diff[k]
            mark[x >> 6] |= one << np.uint64(x & 63)
            touched[count] = x
            count += 1
            for e in range(fan_start[x], fan_start[x + 1]):
                lv = _push(fan_rows[e], table, level_start, bucket, bucket_count, scheduled)
                if lv >= 0:
                    low = min(low, lv)
                    high = max(high, lv)
        for k in range(site_rows.shape[0]):
            lv = _push(site_rows[k], table, level_start, bucket, bucket_count, scheduled)
            if lv >= 0:
                low = min(low, lv)
                high = max(high, lv)

        # Gates in level order
        lv = low
        while lv <= high:
            base = level_start[lv]
            stats[0] += bucket_count[lv]
            for i in range(bucket_count[lv]):
                r = bucket[base + i]
                scheduled[r] = 0
                op = table[r, ROW_KIND]
                faulty = row_fault[r] != 0
                a = _word(row, diff, mark, table[r, ROW_A])
                if faulty:
                    p = slot_of[4 * r]
                    if p >= 0:
                        a = (a & and_mask[p]) | or_mask[p]
                if op == OP_BUF1:
                    v = a
                elif op == OP_INV1:
                    v = ~a
                else:
                    b = _word(row, diff, mark, table[r, ROW_B])
                    if faulty:
                        p = slot_of[4 * r + 1]
                        if p >= 0:
                            b = (b & and_mask[p]) | or_mask[p]
                    if op == OP_AND2:
                        v = a & b
                    elif op == OP_OR2:
                        v = a | b
                    elif op == OP_XOR2:
                        v = a ^ b
                    elif op == OP_MUX21:
                        c = _word(row, diff, mark, table[r, ROW_S])
                        if faulty:
                            p = slot_of[4 * r + 2]
                            if p >= 0:
                                c = (c & and_mask[p]) | or_mask[p]
                        v = (a & ~c) | (b & c)
                    elif op == OP_NAND2:
                        v = ~(a & b)
                    elif op == OP_NOR2:
                        v = ~(a | b)
                    elif op == OP_XNOR2:
                        v = ~(a ^ b)
                    else:
                        raise ValueError('unknown primitive')
                if faulty:
                    p = slot_of[4 * r + 3]
                    if p >= 0:
                        v = (v & and_mask[p]) | or_mask[p]
                o = table[r, ROW_OUT]
                d = v ^ (zero - ((row[o >> 6] >> np.uint64(o & 63)) & one))
                if d != zero:
                    diff[o] = d
                    mark[o >> 6] |= one << np.uint64(o & 63)
                    touched[count] = o
                    count += 1
                    for e in range(fan_start[o], fan_start[o + 1]):
                        nl = _push(fan_rows[e], table, level_start, bucket, bucket_count,
                                   scheduled)
                        if nl > high:
                            high = nl
                    if cap_start[o] != cap_start[o + 1]:
                        cap_list[ncap] = o
                        ncap += 1
                    for e in range(obs_start[o], obs_start[o + 1]):
                        j = obs_terms[e]
                        if term_dirty[j] == 0:
                            term_dirty[j] = 1
                            dirty_list[ndirty] = j
                            ndirty += 1
            bucket_count[lv] = 0
            lv += 1

        # Record MISR terms that saw a difference
        if ndirty > 0:
            found = zero
            for n in range(ndirty):
                j = dirty_list[n]
                term_dirty[j] = 0
                if (t_kind[j] & sample[t]) == 0:
                    continue
                acc = zero
                for m in range(t_xor.shape[1]):
                    x = t_xor[j, m]
                    if x < 0:
                        break
                    acc ^= _word(row, diff, mark, x)
                x = t_gate[j]
                if x >= 0:
                    acc &= _word(row, diff, mark, x)
                x = t_gate_n[j]
                if x >= 0:
                    acc &= ~_word(row, diff, mark, x)
                found |= acc ^ (zero - np.uint64(t_good[t, j]))
            found &= alive
            if found != zero:
                for bit in range(64):
                    if (found >> np.uint64(bit)) & one:
                        detected_at[bit] = t
                alive &= ~found
                for p in range(and_mask.shape[0]):
                    and_mask[p] |= found
                    or_mask[p] &= ~found

        # Clock edge
        nnew = 0
        for n in range(ncap):
            x = cap_list[n]
            d = diff[x] & alive
            if d == zero:
                continue
            for e in range(cap_start[x], cap_start[x + 1]):
                f = cap_flops[e]
                if flop_slot[f] < 0:
                    new_flop[nnew] = f
                    new_diff[nnew] = d
                    nnew += 1
        for k in range(site_flops.shape[0]):
            f = site_flops[k]
            x = ff_d[f]
            g = zero - ((row[x >> 6] >> np.uint64(x & 63)) & one)
            p = flop_slot[f]
            v = (_word(row, diff, mark, x) & and_mask[p]) | or_mask[p]
            d = (v ^ g) & alive
            if d != zero:
                new_flop[nnew] = f
                new_diff[nnew] = d
                nnew += 1
        for n in range(count):
            x = touched[n]
            mark[x >> 6] = zero
        for n in range(nnew):
            state_flop[n] = new_flop[n]
            state_diff[n] = new_diff[n]
        nstate = nnew
    return nstate, alive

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

    def net(self, line_index):
        """Name of the netlist wire that carries the line."""
        line = self.circuit.lines[line_index]
        if line.driver.kind == '__fork__':
            return line.driver.name
        if line.reader.kind == '__fork__':
            return line.reader.name
        return line.driver.name

    def cells(self, line_index):
        line = self.circuit.lines[line_index]
        found = []
        if line.driver.kind not in ('__fork__', 'input'):
            found.append(line.driver)
        if line.reader.kind == '__fork__':
            found += [node for node, _, _ in self.terminals(line)]
        elif line.reader.kind != 'output':
            found.append(line.reader)
        return found

    def unit(self, line_index):
        """lvt_tree or lvt_seq, from the cells on either end of the line."""
        names = set()
        for node in self.cells(line_index):
            match = UNIT_NAME.search(node.name)
            if match:
                names.add('lvt_' + match.group(2))
        if len(names) == 1:
            return names.pop()
        return '+'.join(sorted(names)) if names else '?'

    def signal(self, line_index):
        """RTL signal behind a wire: its own name, or the nearest named wire after it."""
        queue = [self.circuit.lines[line_index]]
        seen = set()
        while queue and len(seen) < 200:
            line = queue.pop(0)
            if line.index in seen:
                continue
            seen.add(line.index)
            name = self.net(line.index)
            if '$' not in name:
                return re.sub(r'\[\d+\]', '', name.lstrip('\\'))
            node = line.reader
            if node.kind == 'output':
                continue
            queue += [out for out in node.outs if out is not None]
        name = self.net(line_index)
        match = re.search(r'\\(u_\w+)\.', name)
        return (match.group(1) if match else '?') + ' unnamed'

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
    """Record MISR input bits as the wrapper forms them: (kind, xor list, gate, gate_n, V bit).

    A bit counts only in a clock with a MISR step. The step itself is a term too, so that a
    fault which adds or drops a step is seen in that clock.
    """
    out = netlist.outputs

    def po(name, bit=None):
        key = name if bit is None else f'{name}[{bit}]'
        if key not in out:
            raise SystemExit(f'netlist output missing: {key}')
        return out[key]

    step = po('record_step_o')
    terms = [(SAMPLE_RECORD, [po('record_term_o', b)], step, -1, b) for b in range(RECORD_WIDTH)]
    terms.append((SAMPLE_RECORD, [step], -1, -1, -1))

    # Word valid at the tree and sequencer outputs, watched in the good machine only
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
        self.sample = np.full(clocks, SAMPLE_RECORD, dtype=np.int32)
        self.step_term = len(self.terms) - 3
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

    def word_kernel_terms(self, last):
        """Terms of the good machine from the word kernel, clocks 0 to last."""
        group = self.netlist.prepare([])
        record = np.zeros(self.good.shape, dtype=np.uint8)
        pi_state = np.zeros(len(self.stimulus.pi_locs), dtype=np.uint8)
        self.run(group, 0, last, pi_state, record)
        return record[:last]

    def good_machine(self, model):
        """Terms of every clock from the stored good machine, and the record MISR inputs."""
        for j in range(len(self.terms)):
            self.good[:, j] = model.term_values(j)
        vectors = []
        for clock in np.flatnonzero(self.good[:, self.step_term]):
            v = 0
            for j, term in enumerate(self.terms):
                if term[4] >= 0:
                    v |= int(self.good[clock, j]) << term[4]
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


# EVENT-DRIVEN FAULT SIMULATION
class EventModel:
    """Netlist in level order with a storage location per line and the good machine stored."""

    def __init__(self, netlist, stimulus, runner):
        started = time.time()
        circuit = netlist.circuit
        model = sim.SimOps(circuit, strip_forks=True, c_reuse=False)
        self.netlist = netlist
        self.runner = runner
        ops = np.asarray(model.ops[:, :5], dtype=np.int64)
        locs = model.c_locs.astype(np.int64)
        self.loc_count = int(model.c_len)
        self.kind = np.ascontiguousarray(ops[:, 0], dtype=np.int32)
        self.out_loc = np.ascontiguousarray(locs[ops[:, 1]], dtype=np.int32)
        self.in_a = np.ascontiguousarray(locs[ops[:, 2]], dtype=np.int32)
        self.in_b = np.ascontiguousarray(locs[ops[:, 3]], dtype=np.int32)
        self.in_s = np.ascontiguousarray(locs[ops[:, 4]], dtype=np.int32)
        self.row_of = {int(out): row for row, out in enumerate(ops[:, 1])}
        rows = len(ops)
        if np.any(self.out_loc < 0) or len(np.unique(self.out_loc)) != rows:
            raise SystemExit('event model: every primitive needs a location of its own')

        # Levels, checked so that every gate reads only lower levels
        self.level_start = np.asarray(model.level_starts.tolist() + [rows], dtype=np.int32)
        self.level_of = np.zeros(rows, dtype=np.int32)
        for lv, (start, stop) in enumerate(zip(model.level_starts, model.level_stops)):
            self.level_of[start:stop] = lv
        producer_level = np.full(self.loc_count, -1, dtype=np.int32)
        producer_level[self.out_loc] = self.level_of
        unary = np.isin(self.kind, [OP_BUF1, OP_INV1])
        mux = self.kind == OP_MUX21
        readers = [(self.in_a, np.ones(rows, dtype=bool)), (self.in_b, ~unary), (self.in_s, mux)]
        for column, used in readers:
            if np.any(producer_level[column[used]] >= self.level_of[used]):
                raise SystemExit('event model: a gate reads a gate of its own or a later level')

        # Gates and flip-flops reading each location
        pairs_loc = np.concatenate([column[used] for column, used in readers])
        pairs_row = np.concatenate([np.flatnonzero(used) for _, used in readers])
        pairs = np.unique(np.stack([pairs_loc, pairs_row], axis=1), axis=0)
        self.fan_start, self.fan_rows = csr(pairs[:, 0], pairs[:, 1], self.loc_count)
        self.table = np.ascontiguousarray(np.stack(
            [self.kind, self.in_a, self.in_b, self.in_s, self.out_loc, self.level_of], axis=1),
            dtype=np.int32)
        io_count = len(circuit.io_nodes)
        flops = range(io_count, len(circuit.s_nodes))
        self.ff_q = np.array([locs[model.ppi_offset + i] for i in flops], dtype=np.int32)
        self.ff_d = np.array([locs[model.ppo_offset + i] for i in flops], dtype=np.int32)
        self.cap_start, self.cap_flops = csr(self.ff_d, np.arange(len(self.ff_d)), self.loc_count)
        self.outputs = {}
        self.inputs = {}
        for index, node in enumerate(circuit.io_nodes):
            if len(node.ins) == 0:
                self.inputs[node.name] = int(locs[model.ppi_offset + index])
            else:
                self.outputs[node.name] = int(locs[model.ppo_offset + index])

        # Signature terms on these locations
        translate = {netlist.outputs[name]: loc for name, loc in self.outputs.items()}
        terms = runner.terms
        self.t_kind = runner.kind
        self.t_xor = np.array([[translate.get(int(x), -1) if x >= 0 else -1 for x in row]
                               for row in runner.xor], dtype=np.int32)
        self.t_gate = np.array([translate[g] if g >= 0 else -1 for g in runner.gate], dtype=np.int32)
        self.t_gate_n = np.array([translate[g] if g >= 0 else -1 for g in runner.gate_n], dtype=np.int32)
        if np.count_nonzero(self.t_xor >= 0) != np.count_nonzero(runner.xor >= 0):
            raise SystemExit('event model: a signature term reads no output port')
        obs = []
        for j in range(len(terms)):
            for x in list(self.t_xor[j][self.t_xor[j] >= 0]) + [self.t_gate[j], self.t_gate_n[j]]:
                if x >= 0:
                    obs.append((int(x), j))
        obs = np.unique(np.array(obs, dtype=np.int64), axis=0)
        self.obs_start, self.obs_terms = csr(obs[:, 0], obs[:, 1], self.loc_count)

        # Inputs in this location map
        translate_in = {netlist.inputs[name]: loc for name, loc in self.inputs.items()}
        self.pi_locs = np.array([translate_in[int(x)] for x in stimulus.pi_locs], dtype=np.int32)
        self.stimulus = stimulus
        self.sample = runner.sample
        self.setup_seconds = time.time() - started

        started = time.time()
        self.good = good_values(self.table, self.pi_locs, stimulus.change_start,
                                stimulus.change_pi, stimulus.change_value, self.ff_q, self.ff_d,
                                self.loc_count, stimulus.clocks)
        self.good_seconds = time.time() - started

    def bits(self, loc):
        """Good value of one location at every clock."""
        words = self.good[:, loc >> 6]
        return ((words >> np.uint64(loc & 63)) & np.uint64(1)).astype(np.uint8)

    def term_values(self, j):
        acc = np.zeros(self.stimulus.clocks, dtype=np.uint8)
        for x in self.t_xor[j]:
            if x >= 0:
                acc ^= self.bits(x)
        if self.t_gate[j] >= 0:
            acc &= self.bits(self.t_gate[j])
        if self.t_gate_n[j] >= 0:
            acc &= 1 - self.bits(self.t_gate_n[j])
        return acc

    def check_good(self, runner, clocks, log):
        """The stored good machine must give the word kernel's terms on the first clocks."""
        clocks = min(clocks, self.stimulus.clocks)
        started = time.time()
        expected = runner.word_kernel_terms(clocks)
        bad = int(np.count_nonzero(expected != runner.good[:clocks]))
        log(f'good machine: {self.good.nbytes / 2**30:.2f} GiB stored in {self.good_seconds:.0f} s, '
            f'{len(self.kind)} primitives on {len(self.level_start) - 1} levels; '
            f'terms of the first {clocks} clocks against the word kernel: {bad} differ '
            f'({time.time() - started:.0f} s)')
        if bad:
            raise SystemExit('FAIL: the stored good machine differs from the word kernel')

    def targets(self, line_index):
        """Where a fault on the line acts: ('out', row), or pins ('pin', row, pin) and ('flop', f)."""
        netlist = self.netlist
        if line_index in self.row_of:
            return (('out', self.row_of[line_index]),)
        line = netlist.circuit.lines[line_index]
        found = []
        for node, pin, read_line in netlist.terminals(line):
            if node in netlist.flop_of:
                found.append(('flop', netlist.flop_of[node]))
            else:
                found.append(('pin', self.row_of[node.outs[0].index], pin))
        return tuple(found)


def csr(keys, values, size):
    keys = np.asarray(keys, dtype=np.int64)
    values = np.asarray(values, dtype=np.int64)
    order = np.argsort(keys, kind='stable')
    start = np.zeros(size + 1, dtype=np.int64)
    np.add.at(start, keys + 1, 1)
    return np.cumsum(start).astype(np.int32), values[order].astype(np.int32)


class EventWorker:
    """Scratch arrays of one process and the group set-up around run_group."""

    def __init__(self, model):
        self.model = model
        rows = len(model.kind)
        flops = len(model.ff_q)
        self.slot_of = np.full(4 * rows, -1, dtype=np.int32)
        self.flop_slot = np.full(flops, -1, dtype=np.int32)
        self.diff = np.zeros(model.loc_count, dtype=np.uint64)
        self.mark = np.zeros((model.loc_count + 63) // 64, dtype=np.uint64)
        self.row_fault = np.zeros(rows, dtype=np.uint8)
        self.scheduled = np.zeros(rows, dtype=np.uint8)
        self.bucket = np.zeros(rows, dtype=np.int32)
        self.bucket_count = np.zeros(len(model.level_start) - 1, dtype=np.int32)
        self.touched = np.zeros(model.loc_count, dtype=np.int32)
        self.cap_list = np.zeros(model.loc_count, dtype=np.int32)
        self.term_dirty = np.zeros(len(model.t_kind), dtype=np.uint8)
        self.dirty_list = np.zeros(len(model.t_kind), dtype=np.int32)
        self.new_flop = np.zeros(flops, dtype=np.int32)
        self.new_diff = np.zeros(flops, dtype=np.uint64)
        self.stats = np.zeros(4, dtype=np.int64)  # gate evaluations, group clocks, flop differences

    def build(self, faults, targets):
        """Fault slots of one group. Returns None where two lines meet at one pin."""
        model = self.model
        slot_line = {}
        slot_loc = []
        keys = []
        for line, _ in faults:
            if line in slot_line:
                continue
            slot = len(slot_line)
            slot_line[line] = slot
            target = targets[line][0]
            if target[0] == 'out':
                slot_loc.append(model.out_loc[target[1]])
            elif target[0] == 'pin':
                slot_loc.append((model.in_a, model.in_b, model.in_s)[target[2]][target[1]])
            else:
                slot_loc.append(model.ff_d[target[1]])
            for key in target_keys(targets[line]):
                keys.append((key, slot))
        taken = {}
        for key, slot in keys:
            if taken.setdefault(key, slot) != slot:
                return None
        and_mask = np.full(len(slot_line), ONES, dtype=np.uint64)
        or_mask = np.zeros(len(slot_line), dtype=np.uint64)
        for bit, (line, value) in enumerate(faults):
            mask = np.uint64(1) << np.uint64(bit)
            if value:
                or_mask[slot_line[line]] |= mask
            else:
                and_mask[slot_line[line]] &= ~mask
        site_rows = sorted(set(k[1] // 4 for k, _ in keys if k[0] == 'slot'))
        site_flops = sorted(set(k[1] for k, _ in keys if k[0] == 'flop'))
        return (taken, and_mask, or_mask, np.array(slot_loc, dtype=np.int32),
                np.array(site_rows, dtype=np.int32), np.array(site_flops, dtype=np.int32))

    def run(self, first, last, faults, targets, states):
        """Runs up to 64 faults with their flip-flop differences. Returns detect clocks and states."""
        model = self.model
        setup = self.build(faults, targets)
        if setup is None:
            raise ValueError('pin conflict')
        taken, and_mask, or_mask, slot_loc, site_rows, site_flops = setup
        for (kind, index), slot in taken.items():
            if kind == 'slot':
                self.slot_of[index] = slot
                self.row_fault[index // 4] = 1
            else:
                self.flop_slot[index] = slot

        # Flip-flop differences of every fault, merged into words
        flops = len(model.ff_q)
        state_flop = np.zeros(flops, dtype=np.int32)
        state_diff = np.zeros(flops, dtype=np.uint64)
        merged = {}
        for bit, state in enumerate(states):
            for f in state:
                merged[f] = merged.get(f, 0) | (1 << bit)
        nstate = len(merged)
        if nstate:
            state_flop[:nstate] = list(merged.keys())
            state_diff[:nstate] = np.array(list(merged.values()), dtype=np.uint64)
        alive = np.uint64(ONES if len(faults) == 64 else (1 << len(faults)) - 1)
        detected_at = np.full(64, -1, dtype=np.int64)
        try:
            nstate, alive = run_group(
                first, last, model.good, model.table, model.level_start, model.fan_start,
                model.fan_rows, model.cap_start, model.cap_flops, model.obs_start,
                model.obs_terms, model.ff_q, model.ff_d, self.row_fault, self.slot_of, and_mask,
                or_mask, slot_loc, site_rows, site_flops, self.flop_slot, state_flop, state_diff,
                nstate, model.sample, model.t_kind, model.t_xor, model.t_gate, model.t_gate_n,
                model.runner.good, alive, detected_at, self.diff, self.mark, self.scheduled,
                self.bucket, self.bucket_count, self.touched, self.cap_list, self.term_dirty,
                self.dirty_list, self.new_flop, self.new_diff, self.stats)
        finally:
            for (kind, index), _ in taken.items():
                if kind == 'slot':
                    self.slot_of[index] = -1
                    self.row_fault[index // 4] = 0
                else:
                    self.flop_slot[index] = -1

        # Differences of each fault that goes on
        words = state_diff[:nstate]
        bits = np.unpackbits(words.view(np.uint8).reshape(-1, 8), axis=1, bitorder='little')
        flop_ids = state_flop[:nstate]
        out_states = []
        for bit in range(len(faults)):
            if detected_at[bit] >= 0:
                out_states.append(None)
            else:
                out_states.append(flop_ids[bits[:, bit] != 0].copy())
        return detected_at[:len(faults)], out_states


def target_keys(found):
    keys = []
    for target in found:
        if target[0] == 'out':
            keys.append(('slot', 4 * target[1] + 3))
        elif target[0] == 'pin':
            keys.append(('slot', 4 * target[1] + target[2]))
        else:
            keys.append(('flop', target[1]))
    return keys


def event_chunk(worker, faults, targets, windows_list):
    """Fault dropping over windows, survivors regrouped in their original order."""
    detected = np.full(len(faults), -1, dtype=np.int64)
    states = [np.zeros(0, dtype=np.int32) for _ in faults]
    pending = list(range(len(faults)))
    for first, last in windows_list:
        if not pending:
            break
        survivors = []
        queue = pending
        while queue:
            group = []
            deferred = []
            lines = set()
            taken = set()
            for m in queue:
                line = faults[m][0]
                if len(group) == 64:
                    deferred.append(m)
                    continue
                if line not in lines:
                    keys = target_keys(targets[line])
                    if taken.intersection(keys):
                        deferred.append(m)
                        continue
                    taken.update(keys)
                    lines.add(line)
                group.append(m)
            found, left = worker.run(first, last, [faults[k] for k in group], targets,
                                     [states[k] for k in group])
            for bit, m in enumerate(group):
                if found[bit] >= 0:
                    detected[m] = found[bit]
                else:
                    states[m] = left[bit]
                    survivors.append(m)
            queue = deferred
        pending = sorted(survivors)
    return detected


def locality_order(model, classes, targets):
    """Fault order by the first flip-flop or output each fault site reaches, then by level."""
    rows = len(model.kind)
    flop_count = len(model.ff_q)
    sink = np.full(model.loc_count, np.iinfo(np.int32).max, dtype=np.int64)
    for loc, terms in enumerate(np.diff(model.obs_start)):
        if terms:
            sink[loc] = flop_count + loc
    sink[model.ff_d] = np.minimum(sink[model.ff_d], np.arange(flop_count))
    fan_start, fan_rows, out_loc = model.fan_start, model.fan_rows, model.out_loc
    for r in range(rows - 1, -1, -1):
        o = out_loc[r]
        readers = fan_rows[fan_start[o]:fan_start[o + 1]]
        if len(readers):
            sink[o] = min(sink[o], int(sink[out_loc[readers]].min()))

    def key(index):
        target = targets[classes[index][0][0]][0]
        if target[0] == 'flop':
            return (target[1], 0)
        row = target[1]
        return (int(sink[out_loc[row]]), int(model.level_of[row]))

    return sorted(range(len(classes)), key=key)


_EVENT = {}


def _event_job(span):
    """Worker side of a chunk of the ordered faults."""
    started = time.process_time()
    state = _EVENT
    if 'worker' not in state:
        state['worker'] = EventWorker(state['model'])
    first, last = span
    faults = [state['faults'][k] for k in range(first, last)]
    detected = event_chunk(state['worker'], faults, state['targets'], state['windows'])
    return first, detected, time.process_time() - started


def _check_job(check):
    """Both kernels on the faults of the agreement check."""
    state = _EVENT
    if 'worker' not in state:
        state['worker'] = EventWorker(state['model'])
    started = time.process_time()
    old_found, _, _ = fault_simulation(state['runner'], check, state['group_words'],
                                       state['first_window'], lambda text: None)
    old_cpu = time.process_time() - started
    started = time.process_time()
    new_found = event_chunk(state['worker'], [members[0] for members in check],
                            state['targets'], state['windows'])
    return 'check', old_found, new_found, old_cpu, time.process_time() - started


def event_fault_simulation(model, faults, targets, first_window, jobs, chunk, log, time_limit=0,
                           check=None, runner=None, group_words=32):
    """Fault dropping with the event kernel, chunks of the ordered faults over forked workers.

    The faults of check, if any, also go through the word kernel in a job of their own.
    """
    spans = [(k, min(k + chunk, len(faults))) for k in range(0, len(faults), chunk)]
    _EVENT.clear()
    _EVENT.update(model=model, faults=faults, targets=targets, runner=runner,
                  group_words=group_words, first_window=first_window,
                  windows=list(windows(model.stimulus.clocks, first_window)))
    check_result = None
    detected = np.full(len(faults), -1, dtype=np.int64)
    cpu_seconds = 0.0
    done = 0
    started = time.time()
    last_note = started

    def collect(result):
        nonlocal cpu_seconds, done, last_note, check_result
        if result[0] == 'check':
            check_result = result[1:]
            return
        first, found, cpu = result
        detected[first:first + len(found)] = found
        cpu_seconds += cpu
        done += len(found)
        now = time.time()
        if now - last_note > 60 or done == len(faults):
            last_note = now
            log(f'event kernel: {done}/{len(faults)} faults, {int(np.count_nonzero(detected >= 0))} '
                f'detected, {now - started:.0f} s')

    if jobs <= 1:
        if check:
            collect(_check_job(check))
        for span in spans:
            collect(_event_job(span))
            if time_limit and time.time() - started > time_limit:
                raise SystemExit(f'FAIL: fault simulation not finished within {time_limit} s')
    else:
        # A worker that dies (out of memory, say) breaks the pool and ends the run with an
        # error, where multiprocessing.Pool would wait for it forever.
        import concurrent.futures
        import multiprocessing
        context = multiprocessing.get_context('fork')
        with concurrent.futures.ProcessPoolExecutor(jobs, mp_context=context) as pool:
            futures = [pool.submit(_check_job, check)] if check else []
            futures += [pool.submit(_event_job, span) for span in spans]
            try:
                for future in concurrent.futures.as_completed(
                        futures, timeout=time_limit if time_limit else None):
                    collect(future.result())
            except concurrent.futures.TimeoutError:
                processes = list(pool._processes.values())
                pool.shutdown(wait=False, cancel_futures=True)
                for process in processes:
                    process.terminate()
                raise SystemExit(f'FAIL: fault simulation not finished within {time_limit} s')
    return detected, cpu_seconds, check_result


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
    parser.add_argument('--kernel', choices=('event', 'words'), default='event',
                        help='event-driven differences (default) or the full word-parallel kernel')
    parser.add_argument('--check', type=int, default=192,
                        help='faults run through both kernels, whose verdicts must agree')
    parser.add_argument('--chunk', type=int, default=1024, help='faults per event kernel job')
    parser.add_argument('--undetected', help='file for the undetected faults')
    parser.add_argument('--time-limit', type=float, default=8 * 3600,
                        help='seconds after which the fault simulation fails, 0 for none')
    parser.add_argument('--check-faults', type=int, default=4)
    parser.add_argument('--check-clocks-good', type=int, default=4096)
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
    model = EventModel(netlist, stimulus, runner)
    vectors = runner.good_machine(model)
    good_seconds = time.time() - started
    model.check_good(runner, args.check_clocks_good, log)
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

    failures = []
    chosen = list(range(len(classes)))
    if args.sample and args.sample < len(classes):
        chosen = sorted(random.Random(args.sample_seed).sample(chosen, args.sample))
        log(f'sample: {len(chosen)} collapsed faults drawn uniformly (seed {args.sample_seed})')
    simulated = [classes[i] for i in chosen]

    if args.kernel == 'words':
        started = time.time()
        detected_at, undetected, cpu_seconds = parallel_fault_simulation(
            runner, simulated, args.group_words, args.first_window, args.jobs, log)
        seconds = time.time() - started
        detected = np.full(len(simulated), -1, dtype=np.int64)
        for m, clock in detected_at.items():
            detected[m] = clock
    else:
        targets = {}
        for members in simulated:
            line = members[0][0]
            targets[line] = model.targets(line)
        check = None
        if args.check:
            draw = random.Random(args.sample_seed + 1)
            picks = sorted(draw.sample(range(len(simulated)), min(args.check, len(simulated))))
            check = [simulated[m] for m in picks]
        else:
            log('kernel agreement check: not run (--check 0)')
        order = locality_order(model, simulated, targets)
        started = time.time()
        found, cpu_seconds, check_result = event_fault_simulation(
            model, [simulated[m][0] for m in order], targets, args.first_window, args.jobs,
            args.chunk, log, args.time_limit, check, runner, args.group_words)
        seconds = time.time() - started
        if check and not agreement_check(netlist, check, check_result, log):
            failures.append('the two fault simulation kernels disagree')
        detected = np.full(len(simulated), -1, dtype=np.int64)
        detected[np.array(order, dtype=np.int64)] = found
    log(f'fault simulation: {seconds:.0f} s with {args.jobs} jobs, {cpu_seconds:.0f} CPU s, '
        f'{len(simulated) / max(cpu_seconds, 1e-9):.1f} faults per CPU second')
    if len(chosen) < len(classes):
        # Each window costs in proportion to the faults that enter it.
        scale = len(classes) / len(chosen)
        log(f'full run estimate: {cpu_seconds * scale / 3600:.2f} h on one core for '
            f'{len(classes)} collapsed faults, from this sample')

    # Undetected faults, one per line
    report = args.undetected or os.path.join(os.path.dirname(os.path.abspath(args.netlist)),
                                             'undetected.tsv')
    units = {}
    with open(report, 'w') as out:
        out.write('unit\tsignal\tnet\tstuck\tclass\tsite\n')
        for m, members in enumerate(simulated):
            line, value = members[0]
            unit = netlist.unit(line)
            entry = units.setdefault(unit, [0, 0, 0, 0])
            entry[1] += 1
            entry[3] += len(members)
            if detected[m] >= 0:
                entry[0] += 1
                entry[2] += len(members)
                continue
            out.write(f'{unit}\t{netlist.signal(line)}\t{netlist.net(line)}\t{value}\t'
                      f'{len(members)}\t{netlist.describe(line, value)}\n')
    undetected_count = int(np.count_nonzero(detected < 0))
    log(f'undetected faults: {undetected_count}, written to {report}')
    blocks = {}
    for m, members in enumerate(simulated):
        entry = blocks.setdefault(netlist.block(members[0][0]), [0, 0])
        entry[0] += 1 if detected[m] >= 0 else 0
        entry[1] += 1
    for name, (hit, count) in sorted(blocks.items()):
        log(f'block {name}: {hit}/{count} detected ({100.0 * hit / count:.1f}%)')
    if '?' in units:
        log('FAIL: faults outside lvt_tree and lvt_seq in the list')
        return 1
    hits = int(np.count_nonzero(detected >= 0))
    total = len(simulated)
    coverage = 100.0 * hits / total
    weighted = sum(entry[2] for entry in units.values())
    weighted_total = sum(entry[3] for entry in units.values())
    sampled = len(chosen) < len(classes)
    for unit, (hit, count, whit, wcount) in sorted(units.items()):
        text = f'coverage {unit}: {100.0 * hit / count:.2f}% of collapsed faults ({hit}/{count})'
        if sampled:
            low, high = wilson(hit, count)
            text += f', 95% interval {100 * low:.2f}% to {100 * high:.2f}%'
        else:
            text += f', {100.0 * whit / wcount:.2f}% of uncollapsed ({whit}/{wcount})'
        log(text)
    if sampled:
        low, high = wilson(hits, total)
        log(f'coverage total (sample of {total} of {len(classes)} collapsed faults): {coverage:.2f}% '
            f'({hits}/{total}), 95% interval {100 * low:.2f}% to {100 * high:.2f}%')
    else:
        log(f'coverage total: {coverage:.2f}% of collapsed faults ({hits}/{total}), '
            f'{100.0 * weighted / weighted_total:.2f}% of uncollapsed ({weighted}/{weighted_total})')
    if coverage < args.target:
        failures.append(f'coverage below {args.target}%')
    if failures:
        log('FAIL: ' + '; '.join(failures))
        return 1
    log('PASS')
    return 0


def agreement_check(netlist, check, result, log):
    """Same verdict per fault from both kernels, and no later detection from the event kernel."""
    old_found, new_found, old_cpu, new_cpu = result
    differ = [m for m in range(len(check)) if (m in old_found) != (new_found[m] >= 0)]
    log(f'kernel agreement check: {len(check)} faults over the whole session, {len(old_found)} '
        f'detected by the word kernel ({old_cpu:.0f} CPU s), '
        f'{int(np.count_nonzero(new_found >= 0))} by the event kernel ({new_cpu:.0f} CPU s), '
        f'{len(differ)} verdicts differ')
    late = [m for m in range(len(check)) if m in old_found and new_found[m] >= old_found[m]]
    for m in differ[:10]:
        line, value = check[m][0]
        log(f'  differs: {netlist.describe(line, value)}: word kernel '
            f'{"detected" if m in old_found else "undetected"}, event kernel '
            f'{"detected" if new_found[m] >= 0 else "undetected"}')
    if late:
        log(f'FAIL: the event kernel detects {len(late)} faults after the window in which the '
            f'word kernel did')
        return False
    if differ:
        log('FAIL: the two fault simulation kernels disagree')
        return False
    return True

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
    checks = ((-2, TREE_LATENCY, 'tree'), (-1, SEQ_LATENCY, 'sequencer'),
              (runner.step_term, SEQ_LATENCY, 'record step'))
    for column, latency, name in checks:
        seen = np.flatnonzero(runner.good[:, column])
        expected = words + latency
        if len(seen) != len(expected) or np.any(seen != expected):
            offsets = sorted(set((seen[:len(words)] - words[:len(seen)]).tolist()))[:5]
            raise SystemExit(f'{name} output: {len(seen)} valid words for {len(words)} inputs, '
                             f'offsets {offsets}; the signature would sample the wrong clocks')
    log(f'good machine: every word valid at the tree output after {TREE_LATENCY} clocks '
        f'and at the sequencer output and the record step after {SEQ_LATENCY}')


if __name__ == '__main__':
    sys.exit(main())
