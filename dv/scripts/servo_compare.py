#!/usr/bin/env python3
import argparse
import csv
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import servo_model as sm  # noqa: E402

LIMIT_NS = 2.0
PROPORTIONAL_END_CYCLES = 3  # from the residence count to the addend in force
SUB_PER_NS = 2**32
SUB_PER_SEC = 10**9 * SUB_PER_NS


class Record:
    def __init__(self, row):
        self.node, self.path = row[1], row[2]
        (self.port, self.seq, self.in_ps, self.sec, self.sub, self.given, self.truth,
         self.gm_sec, self.edge_ps, self.edge_sec, self.edge_sub) = (int(v) for v in row[3:14])
        # A far step does not fit 64 bits, so the trace is kept in doubles
        self.steps = np.array([float(int(v)) for v in row[14:]], dtype=np.float64)
        self.sample = sm.Sample(self.in_ps, self.port, self.seq, self.given,
                                self.sec - self.gm_sec)


def read_run(path):
    configs = {}
    records = {}
    for row in csv.reader(path.read_text().splitlines()):
        if not row:
            continue
        if row[0] == "config" and len(row) == 8:
            kp, ki, threshold, window, holdover, nominal = (int(v) for v in row[2:8])
            configs[row[1]] = sm.ServoParams(kp, ki, threshold, window, holdover, nominal)
        elif row[0] == "sample" and len(row) >= 14:
            records.setdefault(row[1], []).append(Record(row))
        else:
            raise ValueError(f"{path}: unparsed line {row[:4]}")
    return configs, records


def sub_between(sec_a, sub_a, sec_b, sub_b):
    """Time of day a - b in 2^-32 ns, an exact integer."""
    return (sec_a - sec_b) * SUB_PER_SEC + (sub_a - sub_b)


def change_cycle(steps, old_addend, new_addend, step_ns):
    """The cycle of a Sync's trace from which the servo's update shows on the time of day.

    The trace holds the increments of the outputs in 2^-16 ns. The change is placed where the
    old and the new addend (and the step) fit the trace best. A change too small to be placed
    moves the time of day by less than a picosecond over the trace.
    """
    if len(steps) == 0:
        return None
    observed = np.cumsum(steps) / 65536.0
    cycles = np.arange(1, len(steps) + 1, dtype=np.float64)
    best, best_cost = 0, np.inf
    for j in range(len(steps)):
        predicted = np.where(cycles <= j, cycles * old_addend,
                             j * old_addend + (cycles - j) * new_addend) * sm.UNIT
        predicted = predicted + np.where(cycles > j, step_ns, 0.0)
        cost = np.max(np.abs(observed - predicted))
        if cost < best_cost:
            best, best_cost = j, cost
    return best


def residence_ns(changes, start, from_ps, to_ps):
    """Residence counter advance between two instants, from the addends in force."""
    edges = [start] + [(at_ps, rate) for at_ps, rate, _, _ in changes]
    total = 0.0
    for n, (at_ps, rate) in enumerate(edges):
        end_ps = edges[n + 1][0] if n + 1 < len(edges) else np.inf
        span = min(end_ps, to_ps) - max(at_ps, from_ps)
        if span > 0:
            total += span / sm.CORE_PERIOD_PS * rate * sm.UNIT
    return total


def compare(node, params, records):
    records.sort(key=lambda r: r.in_ps)
    by_sample = {id(r.sample): r for r in records}
    slave_ports = sorted({r.port for r in records})
    groups = sm.windows([r.sample for r in records], params, slave_ports)
    model = sm.ServoModel(params)

    # Changes of addend and steps, placed in time from the traces. A far step is kept apart as
    # an exact integer of 2^-32 ns, the offset of its path negated.
    changes = []  # (time in ps, addend, step in ns, far step in 2^-32 ns)
    last_taken_ps = None
    addend = params.nominal
    late = []
    steps_made = 0
    last_open_ps = None  # opening of the last window, None while no interval is known
    proportional_end_ps = None  # end of the last update's proportional term
    for window in groups:
        # The proportional term ends 2^(k+1) residence ns after its update, unless a later
        # update or holdover comes first.
        hold_ps = None if last_taken_ps is None else last_taken_ps + params.holdover_ps
        if hold_ps is not None and window.open_ps < hold_ps:
            hold_ps = None
        if proportional_end_ps is not None and proportional_end_ps < window.open_ps and (
                hold_ps is None or proportional_end_ps < hold_ps):
            changes.append((proportional_end_ps, model.end_proportional(), 0.0, 0))
            addend = model.addend
        proportional_end_ps = None
        if hold_ps is not None:
            changes.append((hold_ps, model.holdover(), 0.0, 0))
            addend = model.addend
            last_open_ps = None
        interval_ns = None
        if last_open_ps is not None:
            interval_ns = residence_ns(changes, (records[0].edge_ps, params.nominal),
                                       last_open_ps, window.open_ps)
        last_open_ps = window.open_ps
        k = sm.octave(interval_ns)
        offset_ns, far = sm.combined(window)
        old = addend
        addend, step_ns = model.update(offset_ns, far is not None, k)
        far_sub = 0 if far is None else -far.given * 65536
        steps_made += step_ns != 0.0 or far is not None
        last_taken_ps = window.members[-1].in_ps
        trace = by_sample[id(window.members[-1])]
        j = change_cycle(trace.steps, old, addend, step_ns + far_sub / SUB_PER_NS)
        if j is None:
            raise ValueError(f"{node}: Sync {trace.seq} has no trace")
        at_ps = trace.edge_ps + j * sm.CORE_PERIOD_PS
        late.append((at_ps - window.members[-1].in_ps) / sm.CORE_PERIOD_PS)
        changes.append((at_ps, addend, step_ns, far_sub))
        if far is None and step_ns == 0.0:
            # on the cycle grid of the traces, as each span is counted in whole cycles
            proportional_end_ps = at_ps + (np.ceil(sm.proportional_ns(k) / (addend * sm.UNIT))
                                           + PROPORTIONAL_END_CYCLES) * sm.CORE_PERIOD_PS
    if proportional_end_ps is not None:
        changes.append((proportional_end_ps, model.end_proportional(), 0.0, 0))

    # Time of day at every Sync, from the first one on
    first = records[0]
    times = np.array([r.edge_ps for r in records], dtype=np.float64)
    design_sub = [sub_between(r.edge_sec, r.edge_sub, first.edge_sec, first.edge_sub)
                  for r in records]
    far_sub = [0] * len(records)
    predicted = np.zeros_like(times)
    edges = [(first.edge_ps, params.nominal, 0.0, 0)] + changes
    for n, (at_ps, rate, step_ns, step_sub) in enumerate(edges):
        end_ps = edges[n + 1][0] if n + 1 < len(edges) else np.inf
        span = np.clip(np.minimum(times, end_ps) - at_ps, 0.0, None) / sm.CORE_PERIOD_PS
        predicted += np.round(span) * rate * sm.UNIT
        after = times >= at_ps + sm.CORE_PERIOD_PS / 2
        predicted += np.where(after, step_ns, 0.0)
        far_sub = [total + (step_sub if later else 0) for total, later in zip(far_sub, after)]
    # The far steps are taken out in integers, and only the rest goes to doubles
    design = np.array([(d - f) / SUB_PER_NS for d, f in zip(design_sub, far_sub)])

    # The offsets are those the servo saw, with the node's own ingress timestamp error, so the
    # time of day is compared from the first Sync on for every port
    how = "from the first Sync on"
    error = design - predicted
    worst = int(np.argmax(np.abs(error)))
    print(f"SERVO_MODEL {node}: {len(records)} offsets, {len(groups)} windows, {steps_made} "
          f"steps, updates shown {min(late):.0f} to {max(late):.0f} cycles after the Sync")
    print(f"SERVO_MODEL {node}: time of day against the model {how}: max |error| "
          f"{abs(error[worst]):.3f} ns at Sync {records[worst].seq}, rms "
          f"{np.sqrt(np.mean(error**2)):.3f} ns (limit {LIMIT_NS} ns)")
    return abs(error[worst]) <= LIMIT_NS


# ---------------------------------------------------------------------------
# UNIT TESTBENCH
# ---------------------------------------------------------------------------
START_SEC = 100
STEADY_SYNCS = 16  # Syncs before holdover over which the steady error is taken
SETTLE_SYNCS = 4  # first Syncs of a run, never in the steady error
LOCK_SLACK = 2  # Syncs by which the lock may differ near the 100 ns line
STEADY_SLACK_NS = 1.0
WEIGHT = {1: 1.0, 2: 0.5, 3: 21845.0 / 65536.0}  # of the combined offset


class UnitRun:
    """One gain set of the unit testbench: its settings and its records in order."""

    def __init__(self, row):
        (self.name, kp, ki, threshold, window, holdover, nominal, self.interval_ns) = (
            row[1], *(int(v) for v in row[2:9]))
        self.params = sm.ServoParams(kp, ki, threshold, window, holdover, nominal)
        self.node_ppm, self.gm_ppm = float(row[9]), float(row[10])
        self.paths = int(row[13])
        self.rows = []


def read_unit(path):
    runs = []
    for row in csv.reader(path.read_text().splitlines()):
        if not row:
            continue
        if row[0] == "config" and len(row) == 14:
            runs.append(UnitRun(row))
        elif runs and row[0] in ("sample", "update", "step", "holdover", "addend", "skip",
                                 "status", "end"):
            runs[-1].rows.append(row)
        else:
            raise ValueError(f"{path}: unparsed line {row[:4]}")
    return runs


def true_gm_ns(run, gm_seen, error_ns):
    return gm_seen - error_ns


def run_unit(run):
    """Closes the loop of the model over the grandmaster's Syncs of one run. The model takes the
    time of each update, step and holdover from the records and its own values for all else.
    Returns whether the run matches."""
    params = run.params
    model = sm.ServoModel(params)
    seg_cycle = None  # the model's time of day: at seg_cycle, tod ns after START_SEC
    seg_tod = 0.0
    seg_res = 0.0  # residence ns, never stepped
    addend = params.nominal
    windows = {}  # Sync -> [(cycle, offset ns, true offset ns, error ns)]
    pending = None  # the model's answer to the last window: (addend, step ns)
    open_res = None
    lock_count, locked, lock_model = 0, False, {}
    lock_rtl = {}
    worst, worst_at = 0.0, None
    history = []  # (Sync, model combined offset, cycle of the update, k)
    true_rtl, true_model = {}, {}
    holdover_cycle = None
    ok = True

    def tod_at(cycle):
        return seg_tod + (cycle - seg_cycle) * addend * sm.UNIT

    def res_at(cycle):
        return seg_res + (cycle - seg_cycle) * addend * sm.UNIT

    def move(cycle, new_addend, step_ns=0.0):
        nonlocal seg_cycle, seg_tod, seg_res, addend
        seg_tod, seg_res = tod_at(cycle) + step_ns, res_at(cycle)
        seg_cycle, addend = cycle, new_addend

    pending_k = sm.LOG_MAX
    proportional_end = None  # cycle at which the model's proportional term ends
    for row in run.rows:
        kind = row[0]
        at = int(row[3]) if kind == "sample" else int(row[1]) if kind != "status" else None
        if proportional_end is not None and at is not None and at > proportional_end:
            move(proportional_end, model.end_proportional())
            proportional_end = None
        if kind in ("update", "step", "holdover"):
            proportional_end = None
        if kind == "sample":
            n, path, cycle = int(row[1]), int(row[2]), int(row[3])
            tod_rtl = (int(row[4]) - START_SEC) * 1e9 + int(row[5]) / SUB_PER_NS
            gm_seen = float(row[6]) + float(row[7])
            if seg_cycle is None:
                seg_cycle, seg_tod = cycle, tod_rtl
            model_tod = tod_at(cycle)
            gap = tod_rtl - model_tod
            if abs(gap) > abs(worst):
                worst, worst_at = gap, n
            windows.setdefault(n, []).append((cycle, model_tod - gm_seen, float(row[7])))
            true_rtl[n] = true_rtl.get(n, tod_rtl - float(row[6]))
            true_model[n] = true_model.get(n, model_tod - float(row[6]))
            if len(windows[n]) == run.paths:
                if pending is not None:
                    print(f"SERVO_UNIT {run.name}: Sync {pending[2]} gave no update")
                    return False
                first_cycle = windows[n][0][0]
                interval = None if open_res is None else res_at(first_cycle) - open_res
                open_res = res_at(first_cycle)
                k = sm.octave(interval)
                offsets = [w[1] for w in windows[n]]
                combined = sum(offsets) * WEIGHT[len(offsets)]
                new_addend, step_ns = model.update(combined, False, k)
                pending = (new_addend, step_ns, n)
                history.append((n, combined, k, first_cycle, [w[2] for w in windows[n]]))
                pending_k = k
                m = abs(combined)
                if m > params.step_threshold_ns:
                    lock_count, locked = 0, False
                elif m < sm_lock_ns():
                    locked = locked or lock_count >= 3
                    lock_count = min(lock_count + 1, 4)
                else:
                    lock_count, locked = 0, locked and m < 1000.0
                lock_model[n] = locked
        elif kind in ("update", "step"):
            cycle = int(row[1])
            if pending is None:
                print(f"SERVO_UNIT {run.name}: {kind} at cycle {cycle} without a window")
                return False
            new_addend, step_ns, n = pending
            if (kind == "step") != (step_ns != 0.0):
                print(f"SERVO_UNIT {run.name}: Sync {n} made a {kind}, the model a "
                      f"{'step' if step_ns else 'update'}")
                return False
            move(cycle, new_addend, step_ns)
            pending = None
            if kind == "update":
                proportional_end = cycle + int(np.ceil(sm.proportional_ns(pending_k)
                                                       / (addend * sm.UNIT))) + PROPORTIONAL_END_CYCLES
        elif kind == "holdover":
            holdover_cycle = int(row[1])
            move(holdover_cycle, model.holdover())
            open_res = None
            lock_count, locked = 0, False
        elif kind == "status":
            lock_rtl[int(row[1])] = row[2] == "1"

    # Time of day at every Sync, lock, steady error and holdover drift against the model
    first_lock = lambda locks: next((n for n in sorted(locks) if locks[n]), None)
    lock_n_rtl, lock_n_model = first_lock(lock_rtl), first_lock(lock_model)
    syncs = sorted(true_rtl)
    start = syncs[0]
    print(f"SERVO_UNIT {run.name}: interval {run.interval_ns} ns, KP {int(params.kp)}, "
          f"KI {int(params.ki)}, {len(history)} windows, time of day against the model max "
          f"|error| {abs(worst):.3f} ns at Sync {worst_at} (limit {LIMIT_NS} ns)")
    ok &= abs(worst) <= LIMIT_NS
    as_syncs = lambda n: "none" if n is None else str(n - start + 1)
    print(f"SERVO_UNIT {run.name}: LOCK at Sync {as_syncs(lock_n_rtl)}, model "
          f"{as_syncs(lock_n_model)}")
    if (lock_n_rtl is None) != (lock_n_model is None) or (
            lock_n_rtl is not None and abs(lock_n_rtl - lock_n_model) > LOCK_SLACK):
        ok = False
    if holdover_cycle is None:
        print(f"SERVO_UNIT {run.name}: no holdover")
        return False
    before = [n for n in syncs[SETTLE_SYNCS:] if windows[n][0][0] < holdover_cycle]
    before = before[-STEADY_SYNCS:]
    after = [n for n in syncs if windows[n][0][0] > holdover_cycle]
    rms = lambda table: float(np.sqrt(np.mean([table[n] ** 2 for n in before])))
    print(f"SERVO_UNIT {run.name}: steady error over {len(before)} Syncs before holdover, rms "
          f"{rms(true_rtl):.3f} ns, model {rms(true_model):.3f} ns")
    ok &= abs(rms(true_rtl) - rms(true_model)) <= STEADY_SLACK_NS

    # Drift bound of the Holdover drift section from the last two updates
    last = [h for h in history if h[3] < holdover_cycle][-2:]
    resume = after[0]
    x0, x1 = last[0][1], last[1][1]
    t_c = last[1][3] - last[0][3]
    rho = t_c / 2.0 ** last[1][2]
    gp, gi = rho * params.kp / 2**32, rho * params.ki / 2**32
    phi = ((1 - gi) * x1 - (1 - gp) * x0) / t_c
    t = windows[resume][0][0] - last[1][3]
    noise = sum(abs(w) for w in last[0][4] + last[1][4]) / 2.0
    bound = abs(x1) + t * abs(phi) + t * sm.UNIT + noise * t / t_c
    drift = true_rtl[resume]
    print(f"SERVO_UNIT {run.name}: holdover over {t * sm.CORE_PERIOD_PS / 1e12:.4f} s drifted "
          f"{drift:.3f} ns, model {true_model[resume]:.3f} ns, bound {bound:.3f} ns")
    ok &= abs(drift) <= bound
    return ok


def sm_lock_ns():
    return 100.0


def compare_unit(path):
    ok = True
    runs = read_unit(path)
    if not runs:
        print(f"SERVO_UNIT {path.name}: no runs")
        return False
    for run in runs:
        ok &= run_unit(run)
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run_dir", type=pathlib.Path)
    args = parser.parse_args()
    files = sorted(args.run_dir.glob("servo_*.csv"))
    if not files:
        print(f"SERVO_MODEL no servo records in {args.run_dir}")
        return 1
    ok = True
    for path in files:
        if path.name == "servo_unit.csv":
            ok &= compare_unit(path)
            continue
        configs, records = read_run(path)
        if not configs or not records:
            print(f"SERVO_MODEL {path.name}: no configuration or no offsets")
            ok = False
            continue
        for node, rows in records.items():
            if node not in configs:
                print(f"SERVO_MODEL {path.name}: no configuration for {node}")
                ok = False
                continue
            ok &= compare(node, configs[node], rows)
    print("SERVO_MODEL " + ("pass" if ok else "FAIL"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
