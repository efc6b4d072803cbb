#!/usr/bin/env python3
"""Stuck-at campaign on one narrow PE"""
import argparse
import ctypes
import math
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
from mld_model_py import (FMT_BF16, FMT_INT8, HOOK, NRULE_SUBNORMAL, VC_NAMES, VC_PASS, Model, ptr,  # noqa: E402
                          to_codes)
from mld_fault_net import FaultSim, PeNetlist  # noqa: E402

ROWS = 32
DCOLS = 32
SKIP = 1 << 20
SIGN = 1 << 17
MAGROW = 1 << 21
BUFSEL = 1 << 22
RK_MAG = 4
RK_WABS = 6
ROLE_DATA = 1
ROLE_MAG = 3

# Cycle offsets of the PE ports, counted from the cycle in which pe_act carries the row
PSUM_DELAY = 2
OUT_DELAY = 2 + 3

SAFE, DETECTED, BELOW, ABOVE = range(4)
CLASS_NAMES = ["safe", "detected", "below threshold", "above threshold"]


def log(message):
    print(message, flush=True)


def wilson(hits, total, z=1.96):
    if total == 0:
        return 0.0, 0.0
    p = hits / total
    centre = (p + z * z / (2 * total)) / (1 + z * z / total)
    half = z * math.sqrt(p * (1 - p) / total + z * z / (4 * total * total)) / (1 + z * z / total)
    return centre - half, centre + half


# Workloads
def workloads(smoke):
    sizes = [30] if smoke else [30, 40, 50, 60]
    ranges = [1.0] if smoke else [1.0, 100.0]
    result = []
    for size in sizes:
        for limit in ranges:
            result.append(("BF16 %dx%d (-%g,%g)" % (size, size, limit, limit), FMT_BF16, size, limit))
    for size in sizes:
        result.append(("INT8 %dx%d" % (size, size), FMT_INT8, size, None))
    return result


def make_operands(fmt, size, limit, rng):
    if fmt == FMT_INT8:
        a = rng.integers(-128, 128, (size, size)).astype(np.int8)
        b = rng.integers(-128, 128, (size, size)).astype(np.int8)
        return a.view(np.uint8).astype(np.uint16), b.view(np.uint8).astype(np.uint16)
    a_codes, _ = to_codes(rng.uniform(-limit, limit, (size, size)), fmt)
    b_codes, _ = to_codes(rng.uniform(-limit, limit, (size, size)), fmt)
    return a_codes, b_codes


# Operand values
def op_value(op, int_mode):
    if op & SKIP:
        return 0.0
    if int_mode:
        byte = op & 0xFF
        return float(byte - 256 if byte & 0x80 else byte)
    if op & (1 << 19):
        return math.nan
    if op & (1 << 18):
        return -math.inf if op & SIGN else math.inf
    value = math.ldexp(op & 0xFF, ((op >> 8) & 0x1FF) - 160)
    return -value if op & SIGN else value


def weight_value(op, int_mode):
    if op & SKIP:
        return 0.0
    if int_mode:
        magnitude = op & 0xFF
        return float(-magnitude if op & SIGN else magnitude)
    return op_value(op, False)


# Exact FP32 fused multiply-add on float64 arrays, through round to odd
def fma32(product, acc):
    with np.errstate(invalid="ignore", over="ignore"):
        total = product + acc
        back = total - product
        error = (product - (total - back)) + (acc - back)
        bits = total.view(np.int64)
        nudge = np.isfinite(total) & (error != 0) & ((bits & 1) == 0)
        total = np.where(nudge, np.nextafter(total, np.where(error > 0, np.inf, -np.inf)), total)
        result = total.astype(np.float32)
    result = np.where(np.isnan(result), np.float32(np.nan), result)
    return result.astype(np.float64)


def f32_bits(values):
    bits = values.astype(np.float32).view(np.uint32).copy()
    bits[np.isnan(values)] = 0x7FC00000
    return bits


def bits_f64(bits):
    with np.errstate(invalid="ignore"):
        return np.asarray(bits, dtype=np.uint32).view(np.float32).astype(np.float64)


class Pass:
    """Operands of one pass of the hooked column, lane by lane"""

    def __init__(self, tile, index, int_mode, act, weight, kind, out):
        self.tile = tile
        self.index = index
        self.int_mode = int_mode
        self.act = act
        self.weight = weight
        self.kind = kind
        self.out = out
        nrows, lanes = act.shape
        self.products = np.zeros((nrows, lanes))
        self.skip = np.zeros((nrows, lanes), dtype=bool)
        for lane in range(lanes):
            w = weight_value(int(weight[lane]), int_mode)
            for row in range(nrows):
                op = int(act[row, lane])
                self.skip[row, lane] = bool(op & SKIP) or bool(weight[lane] & SKIP)
                if self.skip[row, lane]:
                    continue
                wv = abs(w) if kind[row] in (RK_MAG, RK_WABS) else w
                with np.errstate(invalid="ignore"):
                    self.products[row, lane] = op_value(op, int_mode) * wv

    # Run lanes [first, last) on the given partial sums of rows
    def accumulate(self, rows, first, last, acc):
        if self.int_mode:
            acc = acc.astype(np.int64)
            for lane in range(first, last):
                term = np.where(self.skip[rows, lane], 0, self.products[rows, lane]).astype(np.int64)
                acc = (acc + term) & 0xFFFFFFFF
            return acc.astype(np.uint32)
        # Keep the bits of a skipped lane, because a skip passes any NaN payload through unchanged
        bits = np.asarray(acc, dtype=np.uint32).copy()
        value = bits_f64(bits)
        for lane in range(first, last):
            summed = fma32(self.products[rows, lane], value)
            keep = self.skip[rows, lane]
            value = np.where(keep, value, summed)
            bits = np.where(keep, bits, f32_bits(summed))
        return bits


class Tile:
    def __init__(self, name, fmt, a_codes, b_codes):
        self.name = name
        self.fmt = fmt
        self.a_codes = a_codes
        self.b_codes = b_codes
        self.passes = []


# Record the hooked column's operands from a fault-free run
def record_tile(model, tile, pcol):
    int_mode = tile.fmt == FMT_INT8
    k_len = tile.a_codes.shape[1]
    captured = []

    def hook(ctx, column, pass_index, attempt, nrows, lanes, act, wgt, kind, out):
        act_rows = np.ctypeslib.as_array(act, shape=(nrows * lanes,)).reshape(nrows, lanes).copy()
        kinds = np.ctypeslib.as_array(kind, shape=(nrows,)).copy()
        outs = np.ctypeslib.as_array(out, shape=(nrows,)).copy()
        wide = np.ctypeslib.as_array(wgt, shape=(lanes,)).copy()
        captured.append((pass_index, act_rows, wide, kinds, outs))

    callback = HOOK(hook)
    model.lib.mld_model_set_hook(callback, None, pcol)
    cls, c_bits, fin, cse, verdict = model.tile(tile.a_codes, tile.b_codes, tile.fmt, tile.fmt)
    model.lib.mld_model_clear_faults()
    if cls != VC_PASS:
        raise RuntimeError("%s: fault-free tile gives %s" % (tile.name, VC_NAMES[cls]))
    tile.golden = c_bits.copy()

    # Take the checker's own magnitudes for the threshold of every output
    role = np.zeros(64, dtype=np.int32)
    logical = np.zeros(64, dtype=np.int32)
    select = np.zeros(64, dtype=np.int32)
    model.lib.mld_model_map(DCOLS, 0, 0, ptr(role, ctypes.c_int), ptr(logical, ctypes.c_int),
                            ptr(select, ctypes.c_int))
    width = tile.b_codes.shape[1]
    mag_column = int(np.flatnonzero(role == ROLE_MAG)[0])
    data_column = [int(np.flatnonzero((role == ROLE_DATA) & (logical == j))[0]) for j in range(width)]
    magnitudes = fin.view(np.float32).astype(np.float64)
    if not int_mode:
        mag_row = int(np.flatnonzero(captured[0][3] == RK_MAG)[0])
        tile.row_magnitude = magnitudes[:tile.a_codes.shape[0], mag_column]
        tile.column_magnitude = magnitudes[mag_row, data_column]

    for pass_index, act_rows, wide, kinds, outs in captured:
        k0 = pass_index * ROWS
        data_rows = tile.a_codes.shape[0]
        weights = np.full(ROWS, SKIP, dtype=np.uint32)
        for lane in range(ROWS):
            k = k0 + lane
            if k >= k_len or wide[lane] & (1 << 36):
                continue
            code = int(tile.b_codes[k, pcol])
            if int_mode:
                value = code - 256 if code & 0x80 else code
                weights[lane] = (SIGN if value < 0 else 0) | abs(value)
            else:
                weights[lane] = model.lib.mld_model_unpack(tile.fmt, code)
            if weight_value(int(weights[lane]), int_mode) != wide_value(int(wide[lane]), int_mode):
                raise RuntimeError("%s: narrow weight of lane %d differs from the model" % (tile.name, lane))
        for row in range(data_rows):
            for lane in range(ROWS):
                k = k0 + lane
                if act_rows[row, lane] & SKIP:
                    continue
                act_rows[row, lane] = model.lib.mld_model_unpack(tile.fmt, int(tile.a_codes[row, k]))
        tile.passes.append(Pass(tile, pass_index, int_mode, act_rows, weights, kinds, outs))


def wide_value(op, int_mode):
    if op & (1 << 36):
        return 0.0
    if int_mode:
        sig = op & 0xFFFFFF
        return float(sig - (1 << 24) if sig & 0x800000 else sig)
    if op & (1 << 35):
        return math.nan
    if op & (1 << 34):
        return -math.inf if op & (1 << 33) else math.inf
    value = math.ldexp(op & 0xFFFFFF, ((op >> 24) & 0x1FF) - 176)
    return -value if op & (1 << 33) else value


# Cycle stream of the PE at one lane
def build_stimulus(passes, lane, netlist):
    fields = [("pe_act", 23), ("pe_wld_valid", 1), ("pe_wld_buf", 1), ("pe_wld_int", 1), ("pe_wld_absa", 1),
              ("pe_wld_weight", 21), ("pe_psum_in", 32)]
    inputs = []
    for name, width in fields:
        bits = netlist.port_bits(name)
        assert len(bits) == width, name
        inputs += bits
    starts = []
    cycle = 8
    for item in passes:
        starts.append(cycle)
        cycle += len(item.kind) + 2
    cycles = cycle + OUT_DELAY + 4
    values = {name: np.zeros(cycles, dtype=np.uint64) for name, _ in fields}
    values["pe_act"][:] = SKIP
    reads = []
    for index, item in enumerate(passes):
        buffer = index % 2
        load = 2 if index == 0 else starts[index - 1] + len(passes[index - 1].kind) // 2
        values["pe_wld_valid"][load] = 1
        values["pe_wld_buf"][load] = buffer
        values["pe_wld_int"][load] = int(item.int_mode)
        values["pe_wld_weight"][load] = int(item.weight[lane])
        rows = np.arange(len(item.kind))
        item.psum_in = item.accumulate(rows, 0, lane, np.zeros(len(rows), dtype=np.uint32))
        item.expected = item.accumulate(rows, lane, lane + 1, item.psum_in)
        column = item.accumulate(rows, lane + 1, ROWS, item.expected)
        if not np.array_equal(column, item.out):
            bad = np.flatnonzero(column != item.out)
            raise RuntimeError("%s pass %d: lane sums differ from the model in %d rows (row %d: %08x, model %08x)"
                               % (item.tile.name, item.index, len(bad), bad[0], column[bad[0]], item.out[bad[0]]))
        for row in rows:
            start = starts[index] + row
            act = int(item.act[row, lane]) | (BUFSEL if buffer else 0)
            if item.kind[row] in (RK_MAG, RK_WABS):
                act |= MAGROW
            values["pe_act"][start] = act
            values["pe_psum_in"][start + PSUM_DELAY] = int(item.psum_in[row])
            reads.append(start + OUT_DELAY)
    stimulus = np.zeros((cycles, len(inputs)), dtype=bool)
    column = 0
    for name, width in fields:
        for bit in range(width):
            stimulus[:, column] = (values[name] >> np.uint64(bit)) & np.uint64(1)
            column += 1
    return stimulus, inputs, np.array(reads)


# Simulate one share of the fault list
SIM_JOB = {}


def simulate_group(job):
    number, group = job
    sim = FaultSim(SIM_JOB["netlist"], [SIM_JOB["faults"][i] for i in group])
    words = sim.run(SIM_JOB["stimulus"], SIM_JOB["inputs"], SIM_JOB["output"], progress=200 if number == 0 else 0)
    return words[SIM_JOB["reads"]].astype(np.uint32)


# Classify one fault on every workload
WORKER = {}


def worker_init(lib_path, tiles, workload_tiles, pcol):
    WORKER["model"] = Model(lib_path)
    WORKER["tiles"] = tiles
    WORKER["workload_tiles"] = workload_tiles
    WORKER["pcol"] = pcol


def run_faulty_tile(model, tile, pcol, replaced):
    def hook(ctx, column, pass_index, attempt, nrows, lanes, act, wgt, kind, out):
        new = replaced.get(pass_index)
        if new is not None:
            out_array = np.ctypeslib.as_array(out, shape=(nrows,))
            out_array[:] = new

    callback = HOOK(hook)
    model.lib.mld_model_set_hook(callback, None, pcol)
    cls, c_bits, _, _, _ = model.tile(tile.a_codes, tile.b_codes, tile.fmt, tile.fmt)
    model.lib.mld_model_clear_faults()
    return cls, c_bits


def tile_class(model, tile, cls, c_bits):
    differs = c_bits != tile.golden
    if not differs.any():
        return SAFE, 0.0
    if cls != VC_PASS:
        return DETECTED, 0.0
    if tile.fmt == FMT_INT8:
        return ABOVE, float(np.count_nonzero(differs))
    m_rows, k_len = tile.a_codes.shape
    kappa, nterm = model.threshold(k_len, m_rows, ROWS, NRULE_SUBNORMAL)
    worst = SAFE
    largest = 0.0
    for i, j in zip(*np.nonzero(differs)):
        x = float(np.uint32(c_bits[i, j]).view(np.float32))
        y = float(np.uint32(tile.golden[i, j]).view(np.float32))
        magnitude = min(tile.row_magnitude[i], tile.column_magnitude[j])
        verdict = model.lib.mld_model_fp_check(x, y, magnitude, kappa, nterm, 0)
        if verdict == 0:
            worst = max(worst, BELOW)
        else:
            worst = ABOVE
        bound = kappa * 2.0 ** -24 * magnitude + nterm * 2.0 ** -149
        if math.isfinite(x) and math.isfinite(y):
            largest = max(largest, abs(x - y) / bound)
        else:
            largest = math.inf
    return worst, largest


def classify(job):
    fault_index, changes = job
    model, tiles, pcol = WORKER["model"], WORKER["tiles"], WORKER["pcol"]
    results = []
    for tile_indices in WORKER["workload_tiles"]:
        worst, flagged, largest = SAFE, False, 0.0
        corrupted, detected = False, True
        for tile_index in tile_indices:
            replaced = changes.get(tile_index)
            if not replaced:
                continue
            cls, c_bits = run_faulty_tile(model, tiles[tile_index], pcol, replaced)
            kind, error = tile_class(model, tiles[tile_index], cls, c_bits)
            flagged = flagged or cls != VC_PASS
            if kind == SAFE:
                continue
            corrupted = True
            if kind == DETECTED:
                continue
            detected = False
            worst = max(worst, kind)
            largest = max(largest, error)
        if not corrupted:
            results.append((SAFE, flagged, 0.0))
        elif detected:
            results.append((DETECTED, True, 0.0))
        else:
            results.append((worst, flagged, largest))
    return fault_index, results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", default="build/model/libmld_model.so")
    parser.add_argument("--netlist", default="build/fault/mld_pe_narrow_gl.v")
    parser.add_argument("--lane", type=int, default=16)
    parser.add_argument("--pcol", type=int, default=5)
    parser.add_argument("--sample", type=int, default=0)
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--smoke", action="store_true")
    parser.add_argument("--csv", default="")
    parser.add_argument("--only", default="", help="run the workloads whose name contains this text")
    args = parser.parse_args()
    started = time.time()

    for path in (args.lib, args.netlist):
        if not os.path.exists(path):
            log("missing %s" % path)
            return 1

    # Load the netlist and collapse the fault list
    log("[fault] loading %s" % args.netlist)
    netlist = PeNetlist(args.netlist)
    all_faults = netlist.fault_list()
    uncollapsed = sum(len(f.members) for f in all_faults)
    log("[fault] %d gates, %d flops, %d lines, %d faults collapsed to %d"
        % (netlist.cells.get("__comb__", 0), netlist.cells.get("__dff__", 0), len(netlist.circuit.lines),
           uncollapsed, len(all_faults)))

    faults = all_faults
    if args.sample and args.sample < len(all_faults):
        rng = np.random.default_rng(args.seed)
        picked = sorted(rng.choice(len(all_faults), args.sample, replace=False))
        faults = [all_faults[i] for i in picked]
        log("[fault] sampled %d faults with seed %d" % (len(faults), args.seed))

    # Name the faults whose class the smoke run must see
    probes = {}
    if args.smoke:
        out_msb = netlist.circuit.io_nodes[netlist.ports["pe_psum_out"][31]].ins[0].index
        absa = netlist.circuit.io_nodes[netlist.ports["pe_wld_absa"][0]].outs[0].index
        for name, line, value in (("output MSB stuck-at-1", out_msb, 1), ("output MSB stuck-at-0", out_msb, 0),
                                  ("pe_wld_absa stuck-at-0", absa, 0), ("pe_wld_absa stuck-at-1", absa, 1)):
            match = [f for f in all_faults if f.covers(line, value)]
            if len(match) != 1:
                log("FAIL no unique fault class for %s" % name)
                return 1
            if match[0] not in faults:
                faults.append(match[0])
            probes[name] = faults.index(match[0])

    # Record the hooked column on every workload
    model = Model(args.lib)
    tiles, workload_tiles, names = [], [], []
    for index, (name, fmt, size, limit) in enumerate(workloads(args.smoke)):
        if args.only not in name:
            continue
        rng = np.random.default_rng(args.seed + 101 * index)
        a_codes, b_codes = make_operands(fmt, size, limit, rng)
        indices = []
        for first in range(0, size, DCOLS):
            last = min(size, first + DCOLS)
            if args.pcol >= last - first:
                continue
            tile = Tile("%s cols %d-%d" % (name, first, last - 1), fmt, a_codes, b_codes[:, first:last].copy())
            record_tile(model, tile, args.pcol)
            indices.append(len(tiles))
            tiles.append(tile)
        workload_tiles.append(indices)
        names.append(name)
        log("[fault] workload %s: %d tiles, %d passes of the hooked column"
            % (name, len(indices), sum(len(tiles[i].passes) for i in indices)))

    passes = [item for tile in tiles for item in tile.passes]
    stimulus, inputs, reads = build_stimulus(passes, args.lane, netlist)
    log("[fault] PE at lane %d of column %d: %d passes, %d rows, %d cycles"
        % (args.lane, args.pcol, len(passes), len(reads), stimulus.shape[0]))

    # Simulate the good machine and every fault over the whole stream
    log("[fault] simulating %d faults in parallel, split over %d jobs" % (len(faults), args.jobs))
    output = netlist.port_bits("pe_psum_out")
    groups = np.array_split(np.arange(len(faults)), args.jobs)
    SIM_JOB.update(netlist=netlist, faults=faults, stimulus=stimulus, inputs=inputs, output=output, reads=reads)
    if args.jobs > 1:
        with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
            parts = pool.map(simulate_group, [(n, group) for n, group in enumerate(groups)])
    else:
        parts = [simulate_group((0, groups[0]))]
    observed = np.concatenate([parts[0][:, :1]] + [part[:, 1:] for part in parts], axis=1)
    if any(not np.array_equal(part[:, 0], parts[0][:, 0]) for part in parts):
        log("FAIL good machines of the simulation jobs disagree")
        return 1
    expected = np.concatenate([item.expected for item in passes])
    mismatch = np.flatnonzero(observed[:, 0] != expected)
    if len(mismatch):
        row = mismatch[0]
        log("FAIL good netlist differs from the model in %d of %d rows (first at row %d: %08x, model %08x)"
            % (len(mismatch), len(expected), row, observed[row, 0], expected[row]))
        return 1
    log("[fault] good netlist matches the model on all %d rows" % len(expected))

    # Propagate faulty lane outputs down the column
    differs = observed[:, 1:] != observed[:, :1]
    active = np.flatnonzero(differs.any(axis=0))
    log("[fault] %d of %d faults change the PE output" % (len(active), len(faults)))
    offsets = np.cumsum([0] + [len(item.kind) for item in passes])
    changes = {index: {} for index in active}
    tile_index = {id(tile): n for n, tile in enumerate(tiles)}
    for pass_number, item in enumerate(passes):
        block = differs[offsets[pass_number]:offsets[pass_number + 1]][:, active]
        touched = np.flatnonzero(block.any(axis=0))
        if len(touched) == 0:
            continue
        rows = np.arange(len(item.kind))
        faulty = observed[offsets[pass_number]:offsets[pass_number + 1], 1 + active[touched]]
        flat_rows = np.tile(rows, len(touched))
        column = item.accumulate(flat_rows, args.lane + 1, ROWS, faulty.T.reshape(-1))
        column = column.reshape(len(touched), len(rows))
        for position, fault_column in zip(touched, column):
            per_tile = changes[active[position]].setdefault(tile_index[id(item.tile)], {})
            per_tile[item.index] = fault_column

    # Run the faulty tiles through the model and its checker
    results = {index: [(SAFE, False, 0.0)] * len(names) for index in range(len(faults))}
    jobs = [(index, changes[index]) for index in active]
    log("[fault] classifying %d faults on %d workloads with %d jobs" % (len(jobs), len(names), args.jobs))
    if args.jobs > 1:
        with multiprocessing.get_context("fork").Pool(args.jobs, worker_init,
                                                      (args.lib, tiles, workload_tiles, args.pcol)) as pool:
            for count, (index, result) in enumerate(pool.imap_unordered(classify, jobs, chunksize=8), 1):
                results[index] = result
                if count % 500 == 0:
                    log("  [classify] %d of %d" % (count, len(jobs)))
    else:
        worker_init(args.lib, tiles, workload_tiles, args.pcol)
        for count, job in enumerate(jobs, 1):
            index, result = classify(job)
            results[index] = result
            if count % 500 == 0:
                log("  [classify] %d of %d" % (count, len(jobs)))

    # Print the table
    log("")
    log("%-26s %7s %7s %9s %7s %7s %9s %9s" % ("Workload", "Safe", "Flagged", "Detected", "Below", "Above",
                                                 "Rate", "Rate(b)"))
    totals = {}
    for w, name in enumerate(names):
        counts = [0, 0, 0, 0]
        flagged = 0
        for index in range(len(faults)):
            kind, flag, _ = results[index][w]
            counts[kind] += 1
            flagged += int(kind == SAFE and flag)
        mode = "INT8" if name.startswith("INT8") else "BF16"
        total = totals.setdefault(mode, [0, 0, 0, 0, 0])
        for n in range(4):
            total[n] += counts[n]
        total[4] += flagged
        dangerous = counts[DETECTED] + counts[BELOW] + counts[ABOVE]
        rate = 100.0 * counts[DETECTED] / dangerous if dangerous else 100.0
        rate_b = 100.0 * counts[DETECTED] / (counts[DETECTED] + counts[ABOVE]) if dangerous else 100.0
        log("%-26s %7d %7d %9d %7d %7d %8.2f%% %8.2f%%" % (name, counts[SAFE], flagged, counts[DETECTED],
                                                            counts[BELOW], counts[ABOVE], rate, rate_b))
    summary = {}
    for mode, total in totals.items():
        dangerous = total[DETECTED] + total[BELOW] + total[ABOVE]
        rate = total[DETECTED] / dangerous if dangerous else 1.0
        rate_b = total[DETECTED] / (total[DETECTED] + total[ABOVE]) if dangerous else 1.0
        low, high = wilson(total[DETECTED], dangerous)
        low_b, high_b = wilson(total[DETECTED], total[DETECTED] + total[ABOVE])
        summary[mode] = (rate, rate_b)
        log("%-26s %7d %7d %9d %7d %7d %8.2f%% %8.2f%%" % ("total " + mode, total[SAFE], total[4],
                                                            total[DETECTED], total[BELOW], total[ABOVE],
                                                            100 * rate, 100 * rate_b))
        log("  %s: 95%% intervals %.2f%% to %.2f%% over %d dangerous pairs, %.2f%% to %.2f%% with below as safe"
            % (mode, 100 * low, 100 * high, dangerous, 100 * low_b, 100 * high_b))

    # Write every fault's classes for later study
    if args.csv:
        with open(args.csv, "w") as table:
            table.write("site,stuck_at,members," + ",".join('"%s"' % name for name in names) + "\n")
            for index, fault in enumerate(faults):
                table.write('"%s",%d,%d,' % (fault.site, fault.value, len(fault.members)))
                table.write(",".join(CLASS_NAMES[results[index][w][0]] for w in range(len(names))) + "\n")
        log("[fault] classes of every fault written to %s" % args.csv)

    # List undetected faults above the threshold
    log("")
    escapes = [(index, w) for index in range(len(faults)) for w in range(len(names))
               if results[index][w][0] == ABOVE]
    log("[fault] %d undetected fault and workload pairs above the threshold" % len(escapes))
    for index, w in escapes:
        log("  %-26s %s (error %.3g times the threshold)" % (names[w], faults[index], results[index][w][2]))

    # Check the smoke probes and the acceptance figures
    failures = []
    if args.smoke:
        for name, index in probes.items():
            kinds = [results[index][w][0] for w in range(len(names))]
            log("[probe] %s: %s" % (name, ", ".join(CLASS_NAMES[k] for k in kinds)))
        for w, name in enumerate(names):
            if results[probes["output MSB stuck-at-1"]][w][0] != DETECTED:
                failures.append("output MSB stuck-at-1 not detected on %s" % name)
            if results[probes["output MSB stuck-at-0"]][w][0] != DETECTED:
                failures.append("output MSB stuck-at-0 not detected on %s" % name)
            if results[probes["pe_wld_absa stuck-at-0"]][w][0] != SAFE:
                failures.append("pe_wld_absa stuck-at-0 not safe on %s" % name)
        if results[probes["pe_wld_absa stuck-at-1"]][0][0] == SAFE:
            failures.append("pe_wld_absa stuck-at-1 is safe on %s" % names[0])
        if sum(1 for index in active for w in range(len(names)) if results[index][w][0] == DETECTED) == 0:
            failures.append("no fault detected")
    else:
        for mode, required in (("INT8", 0.99), ("BF16", 0.97)):
            if mode in summary and summary[mode][1] < required:
                failures.append("%s detection rate %.2f%% below %.0f%%" % (mode, 100 * summary[mode][1], 100 * required))

    log("[fault] run time %.0f s" % (time.time() - started))
    for failure in failures:
        log("FAIL " + failure)
    if failures:
        return 1
    log("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
