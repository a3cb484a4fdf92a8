#!/usr/bin/env python3
"""Prove a hierarchical netlist equal to its RTL, module by module, with eqcheck.

Each kept module of the netlist is proved against a gatesyn reference of its RTL module, with
the parameters of its place and its own kept modules as black boxes. The proofs start at the
top and follow the instances down, so every module is proved once for each set of parameters.
"""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import time

MODULE_RE = re.compile(r"^module\s+(\S+?)\s*\(", re.M)
INSTANCE_RE = re.compile(r"^(\s*)(\S+)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(", re.M)
BOX_COMMENT_RE = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$", re.M)
PARAM_RE = re.compile(r"\.(\w+)\(([^)]*)\)")


def split_modules(netlist):
    """Module name to module text, from a netlist file."""
    text = open(netlist).read()
    modules = {}
    starts = [(m.start(), m.group(1)) for m in MODULE_RE.finditer(text)]
    for index, (start, name) in enumerate(starts):
        end = text.index("endmodule", start) + len("endmodule")
        modules[name] = text[start:end] + "\n"
    return modules


def instances(module_text, types):
    """Instance name to module type, for instances whose type is in types."""
    found = {}
    for m in INSTANCE_RE.finditer(module_text):
        if m.group(2) in types:
            found[m.group(3).strip()] = m.group(2)
    return found


def clean(name):
    """A module name as a plain identifier."""
    return re.sub(r"\W", "_", name.lstrip("\\"))


def literal(value):
    """A Verilog literal as a decimal number for -G."""
    value = value.strip()
    m = re.fullmatch(r"(\d*)'([sS]?)([bBhHdDoO])([0-9a-fA-F_xXzZ]+)", value)
    if not m:
        return value
    base = {"b": 2, "h": 16, "d": 10, "o": 8}[m.group(3).lower()]
    return str(int(m.group(4).replace("_", ""), base))


def box_parameters(boxes_file):
    """Box name to (RTL module, parameters), from the comments of a reference's boxes file."""
    result = {}
    for m in BOX_COMMENT_RE.finditer(open(boxes_file).read()):
        params = [(name, literal(value)) for name, value in PARAM_RE.findall(m.group(3))]
        result[m.group(1)] = (m.group(2), params)
    return result


class Prover:
    def __init__(self, args):
        self.args = args
        self.netlist = split_modules(args.netlist)
        self.sources = args.sources
        rtl = set()
        for source in self.sources:
            rtl.update(re.findall(r"^\s*module\s+(\w+)", open(source).read(), re.M))
        # a netlist module is a copy of the longest RTL module whose name begins its own
        self.kept = {}
        for name in self.netlist:
            plain = name.lstrip("\\")
            bases = [m for m in rtl if plain == m or plain.startswith(m + "_") or plain.startswith(m + "$")]
            if bases:
                self.kept[name] = max(bases, key=len)
        self.rows = []
        self.failed = False
        self.jobs = []

    def log(self, text):
        print(text, flush=True)

    def reference(self, folder, rtl_module, params, keep):
        cmd = ["gatesyn", "ref", "--top", rtl_module, "--boxes-by-parameters", "-o", "in/ref.v",
               "--findings", "in/ref.found"]
        for define in self.args.define:
            cmd += ["-D", define]
        for lib in self.args.lib:
            cmd += ["--lib", lib]
        for name, value in params:
            cmd += ["-G", f"{name}={value}"]
        for module in keep:
            if module != rtl_module:
                cmd += ["--blackbox", module]
        cmd += self.sources
        with open(os.path.join(folder, "ref.log"), "w") as log:
            return subprocess.run(cmd, cwd=folder, stdout=log, stderr=subprocess.STDOUT).returncode

    def candidate(self, folder, net_module):
        """The netlist module, its kept instances given the box names of the reference."""
        ref = open(os.path.join(folder, "in/ref.v")).read()
        boxes_file = os.path.join(folder, "in/ref.v.boxes")
        box_names = set(MODULE_RE.findall(open(boxes_file).read()))
        ref_types = instances(ref, box_names)
        text = self.netlist[net_module]
        net_types = instances(text, set(self.netlist))
        missing = sorted(set(ref_types) - set(net_types))
        extra = sorted(set(net_types) - set(ref_types))
        if missing or extra:
            raise RuntimeError(f"kept instances differ: reference only {missing}, netlist only {extra}")

        def retype(m):
            name = m.group(3).strip()
            if name in ref_types:
                return f"{m.group(1)}{ref_types[name]} {name} ("
            return m.group(0)

        text = INSTANCE_RE.sub(retype, text)
        # the module under proof takes a plain name, since the layout may escape it
        text = MODULE_RE.sub(lambda m: f"module {clean(net_module)} (", text, count=1)
        open(os.path.join(folder, "in/net.v"), "w").write(text)
        return ref_types, net_types

    def job(self, folder, rtl_top, net_top, rtl_module):
        libs = ", ".join(self.args.lib)
        header = self.netlist[net_top].split(";", 1)[0]
        resets = [port for port in ("rst_ni", "dbg_rst_ni") if re.search(rf"\b{port}\b", header)]
        lines = [
            "input_paths:",
            "  - ['in/ref.v', 'in/ref.v.boxes']",
            "  - ['in/net.v', 'in/ref.v.boxes']",
            f"verilog_design1_top: '{rtl_top}'",
            f"verilog_design2_top: '{clean(net_top)}'",
            f"liberty_files: [{libs}]",
            "mode: replace",
            "golden_x: free",
            "coarse_cells: true",
            "clock: ['clk_i']",
            "report_json: report.json",
            "log_file: eq.log",
            f"budget_wall_s: {self.args.budget}",
            f"threads: {self.args.threads}",
        ]
        if resets:
            lines.append("reset: {" + ", ".join(f"{port}: 0" for port in resets) + "}")
            lines.append("reset_cycles: 1")
        if rtl_module in self.args.plain_controls:
            lines += ["controls: plain", "control_rule: off"]
        if self.args.hints:
            lines.append("hints: ['in/stages']")
        open(os.path.join(folder, "job.yaml"), "w").write("\n".join(lines) + "\n")

    def prepare(self, net_module, rtl_module, params, path):
        """Writes the reference, candidate and job of one module, then those below it."""
        folder = os.path.join(self.args.work, clean(net_module))
        if os.path.isdir(folder):
            return
        os.makedirs(os.path.join(folder, "in"))
        keep = sorted(set(self.kept.values()))
        if self.reference(folder, rtl_module, params, keep) != 0:
            self.rows.append((path, net_module, 0, "reference refused", 0.0))
            self.failed = True
            return
        try:
            ref_types, net_types = self.candidate(folder, net_module)
        except RuntimeError as why:
            self.rows.append((path, net_module, 0, str(why), 0.0))
            self.failed = True
            return
        if self.args.hints:
            shutil.copytree(self.args.hints, os.path.join(folder, "in/stages"), copy_function=os.link)
        rtl_top = rtl_module
        ref_text = open(os.path.join(folder, "in/ref.v")).read()
        tops = MODULE_RE.findall(ref_text)
        if tops:
            rtl_top = tops[0]
        self.job(folder, rtl_top, net_module, rtl_module)
        self.jobs.append((path, net_module, folder))
        boxes = box_parameters(os.path.join(folder, "in/ref.v.boxes"))
        for inst, box in sorted(ref_types.items()):
            child_rtl, child_params = boxes.get(box, (box, []))
            self.prepare(net_types[inst], child_rtl, child_params, f"{path}.{inst}")

    def cells(self, net_module):
        text = self.netlist[net_module]
        return sum(1 for m in INSTANCE_RE.finditer(text) if m.group(2) not in self.netlist
                   and m.group(2) not in ("module", "input", "output", "wire", "inout", "assign"))

    def prove(self, job):
        path, net_module, folder = job
        start = time.time()
        with open(os.path.join(folder, "run.log"), "w") as log:
            code = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=folder, stdout=log,
                                  stderr=subprocess.STDOUT).returncode
        seconds = time.time() - start
        verdict = {0: "equivalent", 1: "NOT equivalent", 2: "no answer", 3: "candidate refused",
                   4: "job refused", 5: "could not run"}.get(code, f"exit {code}")
        return (path, net_module, self.cells(net_module), verdict if code else "equivalent", seconds,
                code)

    def run(self):
        os.makedirs(self.args.work, exist_ok=True)
        top = self.args.top
        params = [tuple(p.split("=", 1)) for p in self.args.param]
        self.prepare(top, top, params, top)
        with concurrent.futures.ThreadPoolExecutor(self.args.parallel) as pool:
            for row in pool.map(self.prove, sorted(self.jobs, key=lambda j: -self.cells(j[1]))):
                path, module, cells, verdict, seconds, code = row
                if code != 0:
                    self.failed = True
                self.rows.append((path, module, cells, verdict, seconds))
        self.rows.sort()
        self.log(f"{'module':<28} {'instance':<44} {'cells':>8} {'result':<18} {'time (s)':>8}")
        for path, module, cells, verdict, seconds in self.rows:
            self.log(f"{module:<28} {path:<44} {cells:>8} {verdict:<18} {seconds:>8.0f}")
        summary = {"proofs": len(self.rows), "failed": self.failed,
                   "rows": [dict(zip(("instance", "module", "cells", "result", "seconds"), r)) for r in self.rows]}
        json.dump(summary, open(os.path.join(self.args.work, "proofs.json"), "w"), indent=1)
        proved = sum(1 for r in self.rows if r[3] == "equivalent")
        self.log(f"equivalence: {proved} of {len(self.rows)} modules proved")
        return 1 if self.failed or not self.rows else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--hints")
    parser.add_argument("--plain-controls", action="append", default=[])
    parser.add_argument("--budget", type=int, default=1200)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--parallel", type=int, default=4)
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()
    args.work = os.path.abspath(args.work)
    args.sources = [os.path.abspath(s) for s in args.sources]
    sys.exit(Prover(args).run())


if __name__ == "__main__":
    main()
