#!/usr/bin/env python3
"""Prove a netlist with kept modules equal to its RTL with eqcheck, one job for each kept module
and set of parameters, each with the kept modules below it as black boxes."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

MODULE_RE = re.compile(r"^module\s+(\S+?)\s*\(", re.M)
INSTANCE_RE = re.compile(r"^(\s*)(\S+)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(", re.M)
BOX_RE = re.compile(r"^module\s+(\S+?)\s*\(([^)]*)\)", re.M)
BOX_COMMENT_RE = re.compile(r"^//\s*(\S+):\s*(\S+)\s*#\((.*)\)\s*$", re.M)
PARAM_RE = re.compile(r"\.(\w+)\(([^)]*)\)")
PIN_RE = re.compile(r"\.(\w+)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign"}
VERDICTS = {0: "equivalent", 1: "NOT equivalent", 2: "no answer", 3: "candidate refused",
            4: "job refused", 5: "could not run"}

# A proof of a compute block wrote more certificate than the default 8 GB and filled the disk, so
# proofs of over LARGE_CELLS cells run one at a time, each with the free space less a reserve.
LARGE_CELLS = 100000
DISK_RESERVE_GB = 3


def clean(name):
    return re.sub(r"\W", "_", name.lstrip("\\"))


def literal(value):
    """A Verilog literal as a decimal number for -G."""
    m = re.fullmatch(r"(\d*)'[sS]?([bBhHdDoO])([0-9a-fA-F_]+)", value.strip())
    if not m:
        return value.strip()
    base = {"b": 2, "h": 16, "d": 10, "o": 8}[m.group(2).lower()]
    return str(int(m.group(3).replace("_", ""), base))


def base_module(name, rtl):
    """The longest RTL module name that the netlist module's name begins with."""
    plain = name.lstrip("\\")
    bases = [m for m in rtl if plain == m or plain.startswith(m + "_") or plain.startswith(m + "$")]
    return max(bases, key=len) if bases else None


def instances(text, types):
    """Instance name to type, for the instances of the given types."""
    return {m.group(3).strip(): m.group(2) for m in INSTANCE_RE.finditer(text) if m.group(2) in types}


def instance_pins(text, name):
    """The pin names of one instance."""
    for m in INSTANCE_RE.finditer(text):
        if m.group(3).strip() == name:
            end = text.index(";", m.end())
            return set(PIN_RE.findall(text, m.end(), end))
    return set()


def connections(text, name):
    """Pin name to connected expression, for one instance."""
    for m in INSTANCE_RE.finditer(text):
        if m.group(3).strip() == name:
            body = text[m.end():text.index(";", m.end())]
            return dict(re.findall(r"\.(\w+)\(((?:\\\S+\s|[^()])*)\)", body))
    return {}


def bit_items(expr, widths):
    """The bits of an expression, most significant first, as names or name[index]."""
    expr = expr.strip()
    items = re.findall(r"\\\S+\s*(?:\[[\d:]+\])?|[^,{}\s]+(?:\s*\[[\d:]+\])?", expr[1:-1] if expr.startswith("{") else expr)
    bits = []
    for item in items:
        item = item.replace(" ", "")
        constant = re.match(r"(\d+)'", item)
        select = re.fullmatch(r"(.+?)\[(\d+)(?::(\d+))?\]", item)
        if constant:
            bits += [None] * int(constant.group(1))
        elif select and select.group(3) is not None:
            high, low = int(select.group(2)), int(select.group(3))
            step = -1 if high >= low else 1
            bits += [f"{select.group(1)}[{i}]" for i in range(high, low + step, step)]
        elif item in widths:
            high, low = widths[item]
            step = -1 if high >= low else 1
            bits += [f"{item}[{i}]" for i in range(high, low + step, step)]
        else:
            bits.append(item)
    return bits


def declared_widths(text):
    return {m.group(3): (int(m.group(1)), int(m.group(2)))
            for m in re.finditer(r"^\s*(?:wire|input|output)\s*\[(\d+):(\d+)\]\s*(\S+)\s*;", text, re.M)}


class Prover:
    def __init__(self, args):
        self.args = args
        text = open(args.netlist).read()
        self.netlist = {}
        for m in MODULE_RE.finditer(text):
            end = text.index("endmodule", m.start()) + len("endmodule")
            self.netlist[m.group(1)] = text[m.start():end] + "\n"
        rtl = set()
        for source in args.sources:
            rtl.update(re.findall(r"^\s*module\s+(\w+)", open(source).read(), re.M))
        # a copy of a module in the netlist is named after it with a suffix
        self.kept = sorted({base for base in (base_module(name, rtl) for name in self.netlist) if base})
        self.jobs = []
        self.rows = []

    def cells(self, module):
        return sum(1 for m in INSTANCE_RE.finditer(self.netlist[module])
                   if m.group(2) not in self.netlist and m.group(2) not in KEYWORDS)

    def reference(self, folder, rtl_module, params):
        cmd = ["gatesyn", "ref", "--top", rtl_module, "--boxes-by-parameters", "-o", "in/ref.v",
               "--findings", "in/ref.found"]
        for define in self.args.define:
            cmd += ["-D", define]
        for lib in self.args.lib:
            cmd += ["--lib", lib]
        for name, value in params:
            cmd += ["-G", f"{name}={value}"]
        for module in self.kept:
            if module != rtl_module:
                cmd += ["--blackbox", module]
        with open(os.path.join(folder, "ref.log"), "w") as log:
            return subprocess.run(cmd + self.args.sources, cwd=folder, stdout=log,
                                  stderr=subprocess.STDOUT).returncode

    def candidate(self, folder, net_module):
        """The netlist module under a plain name, its kept instances named as the reference's boxes."""
        ref = open(os.path.join(folder, "in/ref.v")).read()
        boxes = open(os.path.join(folder, "in/ref.v.boxes")).read()
        box_ports = {m.group(1): {p.strip() for p in m.group(2).split(",")} for m in BOX_RE.finditer(boxes)}
        ref_types = instances(ref, set(box_ports))
        net_types = instances(self.netlist[net_module], set(self.netlist))
        if set(ref_types) != set(net_types):
            raise RuntimeError(f"kept instances differ: reference only {sorted(set(ref_types) - set(net_types))},"
                               f" netlist only {sorted(set(net_types) - set(ref_types))}")

        text = self.netlist[net_module]
        for name, box in ref_types.items():
            for pin in sorted(instance_pins(text, name) - box_ports[box]):
                text = self.take_back(text, name, net_types[name], pin)
        self.netlist[net_module] = text

        def retype(m):
            name = m.group(3).strip()
            return f"{m.group(1)}{ref_types[name]} {name} (" if name in ref_types else m.group(0)

        text = INSTANCE_RE.sub(retype, text)
        text = MODULE_RE.sub(f"module {clean(net_module)} (", text, count=1)
        open(os.path.join(folder, "in/net.v"), "w").write(text)
        return MODULE_RE.findall(ref)[0], ref_types, net_types

    def take_back(self, text, inst, child, pin):
        """Repair after the clock tree can give a kept instance a new input port (LPN-0191) that a
        buffer drives with a copy of another of its input bits. The port becomes a wire of the
        module that copies that bit, and the pin leaves the instance. Any other new port stops the
        proof."""
        pins = connections(text, inst)
        buffers = {m.group(3).strip(): (m.group(1).startswith("INV"), m.group(2).strip()) for m in re.finditer(
            r"^\s*((?:BUF|INV|HB)\w*)\s+\S+\s*\(\.A\(([^()]+)\),\s*\.Y\(([^()]+)\)\);", text, re.M)}

        def root(net):
            inverted = False
            while net in buffers:
                flip, net = buffers[net]
                inverted ^= flip
            return net, inverted

        source, inverted = root(pins.get(pin, "").strip())
        widths = declared_widths(text)
        child_text = self.netlist[child]
        child_widths = declared_widths(child_text)
        copy = None
        for other, expr in pins.items():
            if other == pin or not re.search(rf"^\s*input\b.*\b{other}\s*;", child_text, re.M):
                continue
            for position, bit in enumerate(bit_items(expr, widths)):
                if bit and root(bit)[0] == source:
                    high, low = child_widths.get(other, (0, 0))
                    index = high - position if high >= low else high + position
                    copy = (f"{other}[{index}]" if other in child_widths else other, inverted ^ root(bit)[1])
        users = len(re.findall(rf"^\s*{re.escape(child)}\s", "".join(self.netlist.values()), re.M))
        if copy is None or users != 1:
            raise RuntimeError(f"new port {inst}.{pin}")

        # the port becomes a wire of the module, and the pin leaves the instance
        header, body = child_text.split(";", 1)
        header = re.sub(rf",\s*{re.escape(pin)}\s*\)", ")", re.sub(rf"\b{re.escape(pin)},\s*", "", header))
        body = re.sub(rf"^(\s*)input\s+{re.escape(pin)}\s*;", rf"\1wire {pin};", body, count=1, flags=re.M)
        body = body[:body.rindex("endmodule")] + f" assign {pin} = {'~' if copy[1] else ''}{copy[0]};\nendmodule\n"
        self.netlist[child] = header + ";" + body
        print(f"new port {inst}.{pin} taken back as a copy of {'~' if copy[1] else ''}{copy[0]}", flush=True)
        return re.sub(rf",\s*\.{re.escape(pin)}\([^()]*\)", "", text, count=1)

    def write_job(self, folder, rtl_top, net_module, rtl_module):
        header = self.netlist[net_module].split(";", 1)[0]
        resets = [port for port in ("rst_ni", "dbg_rst_ni") if re.search(rf"\b{port}\b", header)]
        lines = [
            "input_paths:",
            "  - ['in/ref.v', 'in/ref.v.boxes']",
            "  - ['in/net.v', 'in/ref.v.boxes']",
            f"verilog_design1_top: '{rtl_top}'",
            f"verilog_design2_top: '{clean(net_module)}'",
            f"liberty_files: [{', '.join(self.args.lib)}]",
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
            lines += ["reset: {" + ", ".join(f"{port}: 0" for port in resets) + "}", "reset_cycles: 1"]
        if rtl_module in self.args.plain_controls:
            lines += ["controls: plain", "control_rule: off"]
        open(os.path.join(folder, "job.yaml"), "w").write("\n".join(lines) + "\n")

    def prepare(self, net_module, rtl_module, params, path):
        folder = os.path.join(self.args.work, clean(net_module))
        if os.path.isdir(folder):
            return
        os.makedirs(os.path.join(folder, "in"))
        if self.reference(folder, rtl_module, params) != 0:
            self.rows.append((path, net_module, self.cells(net_module), "reference refused", 0.0, 1))
            return
        try:
            rtl_top, ref_types, net_types = self.candidate(folder, net_module)
        except RuntimeError as why:
            self.rows.append((path, net_module, self.cells(net_module), str(why), 0.0, 1))
            return
        self.write_job(folder, rtl_top, net_module, rtl_module)
        self.jobs.append((path, net_module, folder))

        # the modules below, with the parameters that the reference gave their boxes
        comments = open(os.path.join(folder, "in/ref.v.boxes")).read()
        box_params = {m.group(1): (m.group(2), [(n, literal(v)) for n, v in PARAM_RE.findall(m.group(3))])
                      for m in BOX_COMMENT_RE.finditer(comments)}
        for inst, box in sorted(ref_types.items()):
            child, child_params = box_params.get(box, (box, []))
            self.prepare(net_types[inst], child, child_params, path + "." + inst.lstrip("\\"))

    def prove(self, job):
        path, net_module, folder = job
        cells = self.cells(net_module)
        if cells > LARGE_CELLS:
            free_gb = shutil.disk_usage(folder).free // 2**30
            with open(os.path.join(folder, "job.yaml"), "a") as job_file:
                job_file.write(f"budget_cert_gb: {max(1, free_gb - DISK_RESERVE_GB)}\n")
        start = time.time()
        with open(os.path.join(folder, "run.log"), "w") as log:
            code = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=folder, stdout=log,
                                  stderr=subprocess.STDOUT).returncode
        return path, net_module, cells, VERDICTS.get(code, f"exit {code}"), time.time() - start, code

    def run(self):
        os.makedirs(self.args.work, exist_ok=True)
        params = [tuple(p.split("=", 1)) for p in self.args.param]
        self.prepare(self.args.top, self.args.top, params, self.args.top)

        # large proofs one at a time beside the pool of the others
        large = [job for job in self.jobs if self.cells(job[1]) > LARGE_CELLS]
        others = sorted((job for job in self.jobs if job not in large), key=lambda job: -self.cells(job[1]))
        with concurrent.futures.ThreadPoolExecutor(self.args.parallel) as pool:
            futures = [pool.submit(self.prove, job) for job in others]
            self.rows += [self.prove(job) for job in large] + [future.result() for future in futures]

        print(f"{'module':<28} {'instance':<48} {'cells':>8} {'result':<18} {'time (s)':>8}")
        for path, module, cells, verdict, seconds, _ in sorted(self.rows):
            print(f"{module:<28} {path:<48} {cells:>8} {verdict:<18} {seconds:>8.0f}")
        proved = sum(1 for row in self.rows if row[5] == 0)
        print(f"equivalence: {proved} of {len(self.rows)} modules proved")
        return 0 if self.rows and proved == len(self.rows) else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--plain-controls", action="append", default=[])
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--parallel", type=int, default=3)
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()
    args.work = os.path.abspath(args.work)
    args.sources = [os.path.abspath(source) for source in args.sources]
    sys.exit(Prover(args).run())


if __name__ == "__main__":
    main()
