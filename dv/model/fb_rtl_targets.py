#!/usr/bin/env python3
# Forward-backward check targets on the RTL

import argparse
import dataclasses
import json
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dof_fixed as fx  # noqa: E402
import dof_float as fl  # noqa: E402
import fb_targets as ft  # noqa: E402
import gen_cases as gc  # noqa: E402
import measure_cases as mc  # noqa: E402

FIRST_TAG = 0x0F01
SECOND_TAG = 0x0F02
INFO = "fb_rtl.json"
OUTCOMES = "fb_model_outcome.npz"


def sequences():
    """The sequences of make test-fb, each as a case name, its sequence, levels and parameter overrides."""
    found = [("fb_rtl_occlusion", ft.OCCLUSION, 3, {})]
    for name, spec, levels, overrides in ft.motion_sequences():
        found.append(("fb_rtl_" + name, spec, levels, overrides))
    return found


def chained_case(name, spec, levels, overrides):
    """Two chained jobs, the second checking its flow against the RTL's records of the first."""
    params = {"op": "params", "set": 0, "seq": "A", "levels": levels, "params": overrides}
    first = {"op": "job", "seq": "A", "tag": FIRST_TAG, "frames": "early", "dump": True}
    second = {"op": "job", "seq": "A", "tag": SECOND_TAG, "prior": "out", "check": True, "buffer": "out2",
              "dump": True}
    return {"name": name, "release": 3, "seed": 641, "sequences": {"A": spec},
            "steps": [{"op": "comment", "text": "the first job runs on frames t-2, t-1 and t, and its records are the "
                                                "second job's prior"},
                      params, first, {"op": "wait_idle"}, second, {"op": "wait_idle"}],
            "measure": [{"kind": "records", "tag": FIRST_TAG}, {"kind": "records", "tag": SECOND_TAG}]}


def write(folder, names):
    """Write one case folder per sequence, with the jobs, parameters and model outcomes the measurement needs."""
    written = 0
    for name, spec, levels, overrides in sequences():
        if names and name not in names:
            continue
        case = chained_case(name, spec, levels, overrides)
        case_folder = os.path.join(folder, name)
        os.makedirs(case_folder, exist_ok=True)
        print("case %s" % name, flush=True)
        start = time.time()
        builder = gc.Builder(case, case_folder)

        # Keep the model's check outcome of every job as it completes
        outcomes = {}
        complete = builder.sc.complete_next

        def keep_outcome(checks=True):
            entry = complete(checks)
            outcomes["tag_%04x" % entry["job"].tag] = entry["result"].fields["check"]
            return entry

        builder.sc.complete_next = keep_outcome
        builder.run()
        np.savez_compressed(os.path.join(case_folder, OUTCOMES), **outcomes)

        # Record the parameters and jobs, so the measurement can rerun the float64 model
        steps = {step.get("tag", step["op"]): step for step in case["steps"]}
        info = {"spec": spec, "params": {str(off): value for off, value in
                                         builder.params_for(steps["params"]).to_regs().items()},
                "second": dataclasses.asdict(builder.job_for(steps[SECOND_TAG]))}
        with open(os.path.join(case_folder, INFO), "w") as handle:
            json.dump(info, handle, indent=1)
        print("  wrote %s in %.1f s" % (case_folder, time.time() - start), flush=True)
        written += 1
    if not written:
        print("FAIL fb rtl: no sequence named %s" % " ".join(names))
        return 1
    return 0


def float_outcome(case_folder, info, first):
    """Outcome of the float64 model's check of the second job against the RTL's records of the first."""
    params = fx.Params.from_regs({int(off): value for off, value in info["params"].items()})
    second = fx.Job(**info["second"])
    memory = fx.load_memory_file(os.path.join(case_folder, "memory.txt"))
    memory.write_rows(first.info["out"], first.info["flow_stride"],
                      first.records.reshape(first.info["height"], -1))
    check = {}
    fl.run_job(memory, second, params, check=check)
    return check["outcome"]


def measure_sequence(meter, folder, name):
    case_folder = os.path.join(folder, name)
    start = time.time()
    with open(os.path.join(case_folder, INFO)) as handle:
        info = json.load(handle)
    jobs = mc.load_case(case_folder)["jobs"]
    first = mc.Dump(case_folder, jobs[str(FIRST_TAG)])
    second = mc.Dump(case_folder, jobs[str(SECOND_TAG)])
    with np.load(os.path.join(case_folder, OUTCOMES)) as data:
        fixed_outcome = data["tag_%04x" % SECOND_TAG]

    # Compare both jobs' records with the fixed-point model
    for tag, dump in ((FIRST_TAG, first), (SECOND_TAG, second)):
        text, _ = meter.first_difference("%s tag %x records against the model" % (name, tag), dump,
                                         mc.model_records(case_folder, jobs[str(tag)]))
        meter.check(text is None, text or "%s tag %x: every record of the RTL equals the model" % (name, tag))

    rtl_occluded = (second.flags & fx.FLAG_OCCLUDED) != 0
    fixed_occluded = fixed_outcome == fx.CHECK_OCCLUDED
    float_check = float_outcome(case_folder, info, first)
    float_occluded = float_check == fx.CHECK_OCCLUDED
    away = ft.inner(rtl_occluded.shape)
    print("fb rtl %s: measured in %.1f s; RTL records flagged OCCLUDED %d" % (name, time.time() - start,
                                                                           int(rtl_occluded.sum())), flush=True)

    # Measure the RTL's flags against the known occlusion, with the models' figures beside them
    seq = gc.make_sequence(info["spec"])
    if seq.layers is not None:
        layers = seq.layers
        selections = (("visible in t only flagged", layers.disoccluded & away, ft.OCCLUDED_TARGET, False),
                      ("visible in all three flagged", layers.visible_all & (layers.boundary_distance > ft.EDGE) & away,
                       ft.FALSE_TARGET, True))
    else:
        selections = (("flagged", away, ft.FALSE_TARGET, True),)
    for label, select, target, most in selections:
        value, count = ft.share(rtl_occluded, select)
        ft.report(meter, "%s RTL %s" % (name, label), value, count, target, most)
        fixed, _ = ft.share(fixed_occluded, select)
        floating, _ = ft.share(float_occluded, select)
        print("fb rtl %s %s: RTL %.4f, fixed-point model %.4f, float64 model %.4f over %d pixels"
              % (name, label, value, fixed, floating, count), flush=True)

    # Compare the RTL's decisions with the float64 model on the pixels either model checked
    # A record does not tell an unchecked pixel from a consistent one, so the fixed-point model's
    # outcome stands in for that and the RTL's OCCLUDED flag for the decision.
    rtl_outcome = np.where(rtl_occluded, fx.CHECK_OCCLUDED, fixed_outcome)
    rtl_outcome = np.where(~rtl_occluded & fixed_occluded, fx.CHECK_CONSISTENT, rtl_outcome)
    agreement, count = fl.occlusion_agreement(rtl_outcome, float_check)
    ft.report(meter, "%s RTL OCCLUDED agreement with float64" % name, agreement, count, ft.AGREEMENT_TARGET, False)


def measure(folder, names):
    meter = mc.Measure()
    for name, _, _, _ in sequences():
        if names and name not in names:
            continue
        try:
            measure_sequence(meter, folder, name)
        except (OSError, KeyError, ValueError) as error:
            meter.check(False, "fb rtl %s: cannot measure: %s: %s" % (name, type(error).__name__, error))
    if meter.passed + meter.failed == 0:
        meter.check(False, "fb rtl: no sequence named %s" % " ".join(names))
    print("test-fb-rtl: %d passed, %d failed" % (meter.passed, meter.failed))
    return 1 if meter.failed else 0


def main():
    parser = argparse.ArgumentParser(description="Measure the targets of the forward-backward check on the RTL")
    parser.add_argument("step", choices=("write", "measure"), help="write the case folders, or measure their runs")
    parser.add_argument("folder", help="folder of the case folders")
    parser.add_argument("names", nargs="*", help="cases (default: fb_rtl_occlusion and every motion sequence)")
    args = parser.parse_args()
    if args.step == "write":
        return write(args.folder, args.names)
    return measure(args.folder, args.names)


if __name__ == "__main__":
    sys.exit(main())
