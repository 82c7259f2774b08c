#!/usr/bin/env python3
# Case generator for jobs that read the prior of another sequence

import argparse
import dataclasses
import glob
import json
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases  # noqa: E402

CASE_FILES = ["release3_one_level.json"]


class Builder(gen_cases.Builder):
    """Adds the job option prior_seq, which names the sequence whose prior the job reads."""

    def job_for(self, spec):
        job = super().job_for(spec)
        source = spec.get("prior_seq")
        if source is None:
            return job
        own = self.layouts[spec["seq"]]
        other = self.layouts[source]
        if other["flow_stride"] != own["flow_stride"]:
            raise ValueError("prior_seq %s has another flow stride than %s" % (source, spec["seq"]))
        return dataclasses.replace(job, prior=other["prior"])


def main():
    parser = argparse.ArgumentParser(description="Write the test case folders of the extra case files")
    parser.add_argument("build", help="folder that receives one sub-folder per case")
    parser.add_argument("names", nargs="*", help="cases to write (default: every case of the files)")
    args = parser.parse_args()

    cases = []
    for name in CASE_FILES:
        with open(os.path.join(gen_cases.CASE_DIR, name)) as handle:
            cases.extend(json.load(handle))
    selected = [case for case in cases if not args.names or case["name"] in args.names]
    if not selected:
        print("gen_extra: no case matches %s" % " ".join(args.names))
        return 1
    for case in selected:
        folder = os.path.join(args.build, case["name"])
        os.makedirs(folder, exist_ok=True)
        for old in glob.glob(os.path.join(folder, "*.txt")):
            os.remove(old)
        print("case %s" % case["name"], flush=True)
        start = time.time()
        Builder(case, folder).run()
        print("  wrote %s in %.1f s" % (folder, time.time() - start), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
