#!/usr/bin/env python3
"""Build and run one cocotb test module on Verilator."""
import argparse
import os
import sys

from cocotb_tools.runner import get_runner


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--testcase", default=None)
    args = parser.parse_args()

    sys.path[:0] = [os.path.abspath("dv"), os.path.abspath("dv/tests")]
    params = dict(p.split("=", 1) for p in args.param)
    build_args = ["-f", os.path.abspath(args.filelist), "--assert", "-Wno-fatal",
                  "-Wno-lint", "-Wno-style", "-O2", "--x-assign", "unique",
                  "--x-initial", "unique", "-j", "0"]
    if args.coverage:
        build_args += ["--coverage-line", "--coverage-user"]
    runner = get_runner("verilator")
    runner.build(hdl_toplevel=args.top, parameters=params, build_dir=args.build,
                 build_args=build_args, timescale=("1ns", "1ps"), cwd=os.getcwd())
    runner.test(hdl_toplevel=args.top, hdl_toplevel_lang="verilog", test_module=args.module, build_dir=args.build,
                test_dir=args.build,
                results_xml=os.path.abspath(os.path.join(args.build, "results.xml")),
                testcase=args.testcase,
                plusargs=["+verilator+rand+reset+2"])
    return 0


if __name__ == "__main__":
    sys.exit(main())
