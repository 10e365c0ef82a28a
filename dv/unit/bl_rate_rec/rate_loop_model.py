#!/usr/bin/env python3
"""Double-precision model of the rate recovery loop, checked against a trace of the RTL.

The trace has one line per frame report, in the order the testbench saw them. The model
runs the same loop equations without quantization on the traced inputs and compares the
rate the RTL set for every updated frame. It exits 1 on any violation.
"""

import argparse
import sys

import numpy as np

COLUMNS = ("frame", "cm", "lost", "fill", "period", "updated", "rate_q8", "pops", "cycles",
           "steady")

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


def moduli(data, frame_words):
    """8 x T_f in cycles at each report, T_f being the last measured period clamped to at
    least one frame at full line rate. A period of 0 marks a report that closed no measured
    period (the first one after a start), and a period that reached the counter's end is no
    measurement either; both keep the previous value."""
    spans = np.zeros(data.size)
    last = frame_words
    for i, row in enumerate(data):
        period = int(row["period"])
        if 0 < period < PERIOD_FULL:
            last = max(period, frame_words)
        spans[i] = 8.0 * last
    return spans


def model_rates(data, spans, kp_shift, ki_shift, target):
    """Rate in entities per frame after each frame's update, NaN where none was made."""
    kp = 2.0**-kp_shift
    ki = 2.0**-ki_shift
    rates = np.full(data.size, np.nan)
    integ = 0.0
    running = False
    for i, row in enumerate(data):
        if not row["updated"]:
            running = False
            continue
        if not running:
            integ = 0.0
            running = True
        err = float(np.clip(float(row["fill"]) - target, ERR_MIN, ERR_MAX))
        if not row["lost"]:
            integ = float(np.clip(integ + ki * err, INT_MIN, INT_MAX))
        delta = float(np.clip(integ + kp * err, DELTA_MIN, DELTA_MAX))
        rates[i] = float(np.clip(float(row["cm"]) + delta, 0.0, spans[i] - RATE_ULP))
    return rates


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
    args = parser.parse_args()

    try:
        data = read_trace(args.trace)
    except (OSError, ValueError) as error:
        print(f"rate model: cannot read {args.trace}: {error}")
        return 1

    failures = []
    spans = moduli(data, args.frame_words)
    rates = model_rates(data, spans, args.kp_shift, args.ki_shift, args.target)
    updated = data["updated"] != 0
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
