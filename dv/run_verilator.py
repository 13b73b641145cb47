#!/usr/bin/env python3
"""Build a design on Verilator once, or run one cocotb test module on a build."""
import argparse
import multiprocessing
import os
import shutil
import sys

import cocotb_tools.runner
from cocotb_tools.runner import get_runner


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["build", "test"])
    parser.add_argument("--top", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--filelist")
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--cxx-opt", help="C++ optimization level of the model, e.g. 0")
    parser.add_argument("--ccache", help="compiler cache folder, shared by the builds")
    parser.add_argument("--groups", help="groups of C++ files of the model (Verilator chooses if not given)")
    parser.add_argument("--module")
    parser.add_argument("--testdir")
    parser.add_argument("--seed", default="1")
    args = parser.parse_args()

    sys.path[:0] = [os.path.abspath("dv"), os.path.abspath("dv/tests")]
    runner = get_runner("verilator")
    if args.mode == "build":
        # Verilator splits the model into one compile group per core, and the runner would
        # otherwise compile only four of them at a time.
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = multiprocessing.cpu_count()
        # The runner calls make on Verilator's own makefile, whose settings only a
        # command-line variable overrides. The runtime library keeps its default
        # optimization, so that every build can take it from the compiler cache.
        settings = []
        if args.cxx_opt is not None:
            settings += [f"OPT_FAST=-O{args.cxx_opt}", f"OPT_SLOW=-O{args.cxx_opt}"]
        if args.ccache and shutil.which("ccache"):
            os.makedirs(args.ccache, exist_ok=True)
            os.environ["CCACHE_DIR"] = os.path.abspath(args.ccache)
            settings.append("OBJCACHE=ccache")
        os.environ["MAKEFLAGS"] = " ".join(filter(None, [os.environ.get("MAKEFLAGS", "")] + settings))
        params = dict(p.split("=", 1) for p in args.param)
        build_args = ["-f", os.path.abspath(args.filelist), "--assert", "-Wno-fatal",
                      "-Wno-lint", "-Wno-style", "-O2", "--x-assign", "unique",
                      "--x-initial", "unique", "-j", "0"]
        if args.coverage:
            build_args += ["--coverage-line", "--coverage-user"]
        if args.groups:
            build_args += ["--output-groups", args.groups]
        runner.build(hdl_toplevel=args.top, parameters=params, build_dir=args.build,
                     build_args=build_args, timescale=("1ns", "1ps"), cwd=os.getcwd())
        return 0

    os.makedirs(args.testdir, exist_ok=True)
    runner.test(hdl_toplevel=args.top, hdl_toplevel_lang="verilog",
                test_module=args.module, build_dir=args.build,
                test_dir=os.path.abspath(args.testdir),
                results_xml=os.path.abspath(os.path.join(args.testdir, "results.xml")),
                seed=args.seed, plusargs=["+verilator+rand+reset+2"])
    return 0


if __name__ == "__main__":
    sys.exit(main())
