#!/usr/bin/env python3
"""Double-precision model of the rate recovery loop, checked against a trace of the RTL.

The trace has one line per frame report, in the order the testbench saw them. The model
runs the same loop equations without quantization on the traced inputs and compares the
rate the RTL set for every updated frame. It exits 1 on any violation.
"""

import argparse
import sys

import numpy as np

COLUMNS = ("frame", "cm", "lost", "fill", "period", "updated", "rate_q8", "tf", "pops",
           "cycles", "steady")

ERR_MIN, ERR_MAX = -4096.0, 4095.0
INT_MIN, INT_MAX = -2048.0, 2048.0 - 2.0**-16
DELTA_MIN, DELTA_MAX = -4096.0, 4096.0 - 2.0**-16
RATE_ULP = 2.0**-8
PERIOD_FULL = 2**18 - 1


def read_trace(path):
    data = np.genfromtxt(path, delimiter=",", names=True, dtype=np.int64)
    if data.size == 0:
        raise ValueError("empty trace")
    data = np.atleast_1d(data)
    missing = [name for name in COLUMNS if name not in data.dtype.names]
    if missing:
        raise ValueError(f"trace lacks columns {missing}")
    return data


def frame_periods(data, frame_words):
    """T_f in cycles after each report, from the raw cycle count between reports. The count
    is floored at one frame at full line rate and, once a period has been taken, capped at
    the previous T_f plus floor(T_f / 8). A period of 0 marks a report that closed no
    measured period (the first one after a start), and a period that reached the counter's
    end is no measurement either. Both keep T_f, and the next period is taken with the floor
    alone. Also returns which reports had their period capped."""
    periods = np.zeros(data.size, dtype=np.int64)
    stretched = np.zeros(data.size, dtype=bool)
    last = frame_words
    measured = False
    for i, row in enumerate(data):
        period = int(row["period"])
        if 0 < period < PERIOD_FULL:
            period = max(period, frame_words)
            stretched[i] = measured and period > last + last // 8
            last = min(period, last + last // 8) if measured else period
            measured = True
        else:
            measured = False
        periods[i] = last
    return periods, stretched


def check_periods(data, periods, failures):
    """T_f of the RTL where the trace has it (-1 where it does not), exactly."""
    traced = data["tf"] >= 0
    wrong = traced & (data["tf"] != periods)
    if wrong.any():
        bad = int(np.flatnonzero(wrong)[0])
        failures.append(f"frame {int(data['frame'][bad])}: RTL T_f {int(data['tf'][bad])}, model "
                        f"{int(periods[bad])} from a measured {int(data['period'][bad])} cycles")
    return int(traced.sum())


def model_rates(data, spans, stretched, kp_shift, ki_shift, target):
    """Rate in entities per frame after each frame's update, NaN where none was made. The
    integrator is cleared by a frame whose period was capped, and it keeps its value in a
    frame that lost its JC, in a frame with Cm = 0, and while the fill is below target in the
    frame after one whose rate was clamped at 0."""
    kp = 2.0**-kp_shift
    ki = 2.0**-ki_shift
    rates = np.full(data.size, np.nan)
    integ = 0.0
    starved = False
    running = False
    for i, row in enumerate(data):
        if not row["updated"]:
            running = False
            continue
        if not running:
            integ = 0.0
            starved = False
            running = True
        cm = float(row["cm"])
        err = float(np.clip(float(row["fill"]) - target, ERR_MIN, ERR_MAX))
        if stretched[i]:
            integ = 0.0
        elif not (row["lost"] or cm == 0.0 or (starved and err < 0.0)):
            integ = float(np.clip(integ + ki * err, INT_MIN, INT_MAX))
        delta = float(np.clip(integ + kp * err, DELTA_MIN, DELTA_MAX))
        starved = cm + delta < 0.0
        rates[i] = float(np.clip(cm + delta, 0.0, spans[i] - RATE_ULP))
    return rates


def wander_check(data, updated, args, failures):
    """Largest sampled fill error over the steady frames, entities."""
    steady = (data["steady"] != 0) & updated
    if steady.sum() < args.min_steady:
        failures.append(f"only {int(steady.sum())} steady frames in the trace")
        return 0.0, 0.0, 0
    errors = data["fill"][steady] - args.target
    low, high = float(errors.min()), float(errors.max())
    wander = max(-low, high)
    if wander > args.wander:
        bad = int(np.flatnonzero(steady)[int(np.argmax(np.abs(errors)))])
        failures.append(f"frame {int(data['frame'][bad])}: steady fill error {wander:.0f} entities "
                        f"beyond {args.wander:.0f}")
    return low, high, int(steady.sum())


def check_pops(data, spans, rates, updated, args, failures):
    """Only the DDA's pops are seen. The RTL rate lies within 2^-8 below the model's and has 8
    fraction bits, so it is the model's rate truncated to 8 fraction bits. Between two reports
    the DDA pops that rate over the modulus per cycle, so the pops counted from a start point
    must match the sum of those rates to within the DDA's phase. A new rate reaches the DDA a
    fixed number of cycles L after its report, which shifts the count by L times the change of
    the rate since the start point. L is not specified, so we look for one L in
    [0, --update-latency] that fits every frame. A rate that is wrong even by a small part of an
    entity per frame adds up over the frames and fits no L."""
    if updated.sum() < args.min_updates:
        failures.append(f"only {int(updated.sum())} loop updates in the trace")
    expected_rate = np.floor(rates * 256.0) / 256.0
    per_cycle = np.where(updated, expected_rate / spans, np.nan)

    latency_low, latency_high = 0.0, float(args.update_latency)
    samples = []
    fitted = True
    index = 0
    while index < data.size:
        # one running stretch: consecutive updated reports
        if not updated[index]:
            index += 1
            continue
        stop = index
        while stop + 1 < data.size and updated[stop + 1]:
            stop += 1
        # counted from the second update of the stretch, because the rate before the first one
        # is not the model's
        gap = 0.0
        weight = 0.0
        for k in range(index + 1, stop):
            cycles = float(data["cycles"][k + 1])
            gap += float(data["pops"][k + 1]) - per_cycle[k] * cycles
            weight += cycles / spans[k]
            change = per_cycle[index] - per_cycle[k]
            samples.append((k + 1, gap, change, weight))
            if abs(change) > 1e-12:
                low = (gap - args.phase_slack) / change
                high = (gap + args.phase_slack) / change
                low, high = min(low, high), max(low, high)
                new_low, new_high = max(latency_low, low), min(latency_high, high)
            else:
                new_low, new_high = latency_low, latency_high
                if abs(gap) > args.phase_slack:
                    new_high = -1.0
            if new_low > new_high:
                failures.append(f"frame {int(data['frame'][k + 1])}: {gap:+.2f} beats between the "
                                f"pops and the model's rate since frame "
                                f"{int(data['frame'][index + 1])} fit no update latency in "
                                f"{latency_low:.1f} to {latency_high:.1f} cycles")
                fitted = False
                break
            latency_low, latency_high = new_low, new_high
        if not fitted:
            break
        index = stop + 1

    # what is left over with the latency that fits best
    latency = 0.5 * (latency_low + latency_high)
    residual = max((abs(gap - latency * change) for _, gap, change, _ in samples), default=0.0)
    mean = 0.0
    resolution = 0.0
    if samples:
        _, gap, change, weight = samples[-1]
        if weight > 0.0:
            mean = (gap - latency * change) / weight
            resolution = args.phase_slack / weight

    low, high, steady = wander_check(data, updated, args, failures)
    print(f"rate model: {data.size} frames, {int(updated.sum())} updates, update latency "
          f"{latency_low:.1f} to {latency_high:.1f} cycles, pops within {residual:.2f} beats of the "
          f"model's rate (slack {args.phase_slack}), mean rate difference {mean:+.4f} +- "
          f"{resolution:.4f} entities per frame, steady fill error {low:+.0f} to {high:+.0f} over {steady} "
          f"frames")
    for failure in failures:
        print(f"rate model: {failure}")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace")
    parser.add_argument("--kp-shift", type=int, required=True)
    parser.add_argument("--ki-shift", type=int, required=True)
    parser.add_argument("--target", type=float, required=True, help="fill target in entities")
    parser.add_argument("--frame-words", type=int, required=True)
    parser.add_argument("--bound", type=float, default=RATE_ULP,
                        help="the RTL rate lies below the model's by less than this, in "
                        "entities per frame")
    parser.add_argument("--wander", type=float, default=32.0,
                        help="largest allowed steady-state fill error, entities")
    parser.add_argument("--pop-slack", type=float, default=4.0,
                        help="largest allowed gap between pops and the traced rate, beats")
    parser.add_argument("--min-updates", type=int, default=20)
    parser.add_argument("--min-steady", type=int, default=20)
    parser.add_argument("--rate-from-pops", action="store_true",
                        help="the trace has no rate (rate_q8 is -1): judge the RTL by its pops "
                        "against the model's rate truncated to 8 fraction bits")
    parser.add_argument("--update-latency", type=int, default=16,
                        help="most cycles from a frame report to its rate in the DDA, for "
                        "--rate-from-pops")
    parser.add_argument("--phase-slack", type=float, default=1.25,
                        help="largest allowed gap between the pops and the model's rate, "
                        "beats, besides the update latency, for --rate-from-pops")
    args = parser.parse_args()

    try:
        data = read_trace(args.trace)
    except (OSError, ValueError) as error:
        print(f"rate model: cannot read {args.trace}: {error}")
        return 1

    failures = []
    periods, stretched = frame_periods(data, args.frame_words)
    spans = 8.0 * periods
    rates = model_rates(data, spans, stretched, args.kp_shift, args.ki_shift, args.target)
    updated = data["updated"] != 0
    traced = check_periods(data, periods, failures)
    print(f"rate model: T_f compared in {traced} frames, {int(stretched.sum())} periods capped")
    if args.rate_from_pops:
        return check_pops(data, spans, rates, updated, args, failures)
    rtl = data["rate_q8"] / 256.0

    # Rate of every updated frame: truncated, so at most the model's and within the bound
    diff = np.where(updated, rtl - rates, 0.0)
    worst = int(np.argmax(np.abs(diff))) if updated.any() else 0
    max_diff = float(np.abs(diff).max()) if updated.any() else 0.0
    if updated.sum() < args.min_updates:
        failures.append(f"only {int(updated.sum())} loop updates in the trace")
    outside = updated & ((diff > 0.0) | (diff <= -args.bound))
    if outside.any():
        bad = int(np.flatnonzero(outside)[0])
        failures.append(f"frame {int(data['frame'][bad])}: RTL rate {rtl[bad]:.6f}, model "
                        f"{rates[bad]:.6f}, difference {diff[bad]:+.6f} outside (-{args.bound}, 0]")

    # Steady-state fill wander
    steady = (data["steady"] != 0) & updated
    wander = 0.0
    if steady.sum() < args.min_steady:
        failures.append(f"only {int(steady.sum())} steady frames in the trace")
    else:
        errors = data["fill"][steady] - args.target
        wander = float(np.abs(errors).max())
        if wander > args.wander:
            failures.append(f"steady fill error {wander:.0f} entities beyond {args.wander:.0f}")

    # Pops follow the rate: the rate and modulus set at report k hold until report k + 1
    pop_gap = 0.0
    if steady.sum() >= 2:
        index = np.flatnonzero(steady)
        index = index[index + 1 < data.size]
        following = index + 1
        expected = rtl[index] * data["cycles"][following] / spans[index]
        pop_gap = float(np.sum(data["pops"][following]) - np.sum(expected))
        if abs(pop_gap) > args.pop_slack:
            failures.append(f"{np.sum(data['pops'][following])} pops over the steady frames, "
                            f"{np.sum(expected):.1f} from the traced rate")

    print(f"rate model: {data.size} frames, {int(updated.sum())} updates, largest rate "
          f"difference {max_diff:.6f} (bound {args.bound}), steady fill error {wander:.0f}, "
          f"pop gap {pop_gap:+.2f} beats")
    for failure in failures:
        print(f"rate model: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
