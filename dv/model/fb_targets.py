#!/usr/bin/env python3
# Forward-backward check targets

import argparse
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dof_fixed as fx  # noqa: E402
import dof_float as fl  # noqa: E402
import gen_cases as gc  # noqa: E402

OCCLUDED_TARGET = 0.50
FALSE_TARGET = 0.02
AGREEMENT_TARGET = 0.98

# Pixels this close to the frame edge or to a layer boundary are left out of the figures
EDGE = 4

OCCLUSION = {"kind": "occlusion", "width": 448, "height": 320, "depth": 12, "seed": 631}
MOTION_CASES = ("acc_translation", "acc_rotation", "acc_divergence")


class Meter:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, text):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
        print("%s %s" % ("PASS" if ok else "FAIL", text), flush=True)


def motion_sequences():
    """The accuracy cases' sequences and parameters, with frame t-2 added for the first job."""
    with open(os.path.join(gc.CASE_DIR, "accuracy.json")) as handle:
        cases = {case["name"]: case for case in json.load(handle)}
    found = []
    for name in MOTION_CASES:
        case = cases[name]
        params = next(step for step in case["steps"] if step["op"] == "params")
        spec = dict(case["sequences"][params["seq"]], early_frame=True)
        found.append((name.replace("acc_", ""), spec, params.get("levels", 1), params.get("params", {})))
    return found


def chained_pair(spec, levels, overrides):
    """Run the first job on frames t-2 to t, then the second with the check on its records in both models."""
    seq = gc.make_sequence(spec)
    memory = fx.Memory()
    layout = gc.simple_layout(seq)
    gc.place_sequence(memory, seq, layout)
    params = fx.Params(width=seq.width, height=seq.height, depth=1 if seq.depth == 12 else 0, levels=levels,
                       frame_stride=layout["frame_stride"], mask_stride=layout["mask_stride"],
                       flow_stride=layout["flow_stride"])
    params = gc.apply_param_overrides(params, overrides)

    # Write the first job's records where the second job reads its prior
    first = fx.Job(prev=layout["early"], cur=layout["prev"], next=layout["cur"], out=layout["out"],
                   stats=layout["stats"], tag=1)
    result = fx.run_job(memory, first, params)
    fx.write_outputs(memory, first, params, result)

    # Check the second job in the fixed-point and the float64 model, against the same prior records
    second = fx.Job(prev=layout["prev"], cur=layout["cur"], next=layout["next"], prior=layout["out"],
                    out=layout["out2"], stats=layout["stats2"], tag=2, prior_en=1, fb_en=1, stats_en=1)
    result = fx.run_job(memory, second, params)
    check = {}
    fl.run_job(memory, second, params, check=check)
    occluded = (result.fields["flags"] & fx.FLAG_OCCLUDED) != 0
    return seq, result.fields["check"], occluded, check["outcome"]


def inner(shape):
    """Pixels more than EDGE pixels from the frame edge."""
    rows, cols = np.mgrid[0:shape[0], 0:shape[1]]
    return (rows > EDGE) & (cols > EDGE) & (rows < shape[0] - 1 - EDGE) & (cols < shape[1] - 1 - EDGE)


def share(flagged, select):
    count = int(select.sum())
    return (float(flagged[select].mean()) if count else float("nan")), count


def report(meter, label, value, count, target, most):
    """Print one figure against its target; a figure over no pixel fails."""
    ok = count > 0 and (value <= target if most else value >= target)
    meter.check(ok, "%s: %.4f over %d pixels, target %s %.2f" % (label, value, count, "at most" if most else "at least",
                                                                 target))
    print("MEASURE fb %s %.4f %d" % (label.replace(" ", "_"), value, count), flush=True)


def measure_sequence(meter, name, spec, levels, overrides):
    start = time.time()
    seq, fixed_outcome, fixed_occluded, float_outcome = chained_pair(spec, levels, overrides)
    float_occluded = float_outcome == fx.CHECK_OCCLUDED
    away = inner(fixed_outcome.shape)
    counts = np.bincount(fixed_outcome.ravel(), minlength=4)
    print("fb %s: %dx%d, %d levels, %.1f s; fixed-point outcomes consistent %d, occluded %d, unchecked %d, read "
          "error %d" % (name, seq.width, seq.height, levels, time.time() - start, *counts[:4]), flush=True)

    # Compare the flags with the known occlusion
    if seq.layers is not None:
        layers = seq.layers
        revealed = layers.disoccluded & away
        stable = layers.visible_all & (layers.boundary_distance > EDGE) & away
        for model, flagged in (("fixed", fixed_occluded), ("float", float_occluded)):
            value, count = share(flagged, revealed)
            report(meter, "%s %s visible in t only flagged" % (name, model), value, count, OCCLUDED_TARGET, False)
            value, count = share(flagged, stable)
            report(meter, "%s %s visible in all three flagged" % (name, model), value, count, FALSE_TARGET, True)

        # Print the shares over the whole masks, frame edge included, for information
        for label, select in (("visible in t only", layers.disoccluded), ("visible in all three", layers.visible_all)):
            value, count = share(fixed_occluded, select)
            print("fb %s: fixed %s, frame edge and layer boundaries included: %.4f over %d pixels"
                  % (name, label, value, count), flush=True)
    else:
        for model, flagged in (("fixed", fixed_occluded), ("float", float_occluded)):
            value, count = share(flagged, away)
            report(meter, "%s %s flagged" % (name, model), value, count, FALSE_TARGET, True)

    # Compare the decisions of the two models
    agreement, count = fl.occlusion_agreement(fixed_outcome, float_outcome)
    report(meter, "%s OCCLUDED agreement" % name, agreement, count, AGREEMENT_TARGET, False)


def main():
    parser = argparse.ArgumentParser(description="Measure the targets of the forward-backward check on the models")
    parser.add_argument("names", nargs="*", help="sequences to measure (default: occlusion and every motion sequence)")
    args = parser.parse_args()

    sequences = [("occlusion", OCCLUSION, 3, {})] + motion_sequences()
    meter = Meter()
    for name, spec, levels, overrides in sequences:
        if args.names and name not in args.names:
            continue
        try:
            measure_sequence(meter, name, spec, levels, overrides)
        except Exception as error:
            meter.check(False, "fb %s: measurement stopped: %s: %s" % (name, type(error).__name__, error))
    if meter.passed + meter.failed == 0:
        meter.check(False, "fb: no sequence named %s" % " ".join(args.names))
    print("%d passed, %d failed" % (meter.passed, meter.failed))
    return 1 if meter.failed else 0


if __name__ == "__main__":
    sys.exit(main())
