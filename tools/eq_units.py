#!/usr/bin/env python3
"""Prove a hierarchical netlist equal to its RTL, module by module, with eqcheck.

Each kept module of the netlist is proved against a gatesyn reference of its RTL module, with
the parameters of its place and its own kept modules as black boxes. The proofs start at the
top and follow the instances down, so every module is proved once for each set of parameters.
"""

import argparse
import concurrent.futures
import gzip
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
# The proof of a compute block wrote more than the 8 GB of certificate that the equivalence tool
# allows by default and filled the disk, so proofs of over LARGE_CELLS cells run one at a time,
# beside the others, each with the free disk space less DISK_RESERVE_GB as its budget.
LARGE_CELLS = 100000
DISK_RESERVE_GB = 3
# A new pin that copies no other pin through buffers may still compute the same function as one.
# The PROOF_TRIES pins whose cones share most cut nets with its own are tried, and cones of more
# than CONE_CELLS cells are left out.
CONE_CELLS = 5000
PROOF_TRIES = 8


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


ASSIGN_RE = re.compile(r"^\s*assign\s+([^=;]+?)\s*=\s*(~?)\s*([^=;~]+?)\s*;", re.M)
STATEMENT_RE = re.compile(r"^\s*(input|output|wire)\s*(?:\[(\d+):(\d+)\])?\s*(\\\S+\s|[A-Za-z_][\w$]*)\s*;", re.M)
PIN_RE = re.compile(r"\.(\w+)\s*\(")
ITEM_RE = re.compile(r"^(\\\S+|[A-Za-z_][\w$]*)\s*(?:\[(\d+)(?::(\d+))?\])?$")


def closing(text, start):
    """The offset of the parenthesis that closes the one before start, past escaped names."""
    depth = 1
    index = start
    while depth:
        char = text[index]
        if char == "\\":
            while not text[index].isspace():
                index += 1
            continue
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        index += 1
    return index - 1


def split_items(expr):
    """The items of a concatenation, most significant first."""
    expr = expr.strip()
    if not (expr.startswith("{") and expr.endswith("}")):
        return [expr]
    items, depth, current = [], 0, ""
    index = 0
    body = expr[1:-1]
    while index < len(body):
        char = body[index]
        if char == "\\":
            end = index
            while end < len(body) and not body[end].isspace():
                end += 1
            current += body[index:end] + " "
            index = end
            continue
        if char in "{(":
            depth += 1
        elif char in "})":
            depth -= 1
        if char == "," and depth == 0:
            items.append(current.strip())
            current = ""
        else:
            current += char
        index += 1
    if current.strip():
        items.append(current.strip())
    return items


def liberty_cells(files):
    """Cell name to its output pins and buses, and cell name to its file for the cells whose
    outputs are all functions of their inputs."""
    outputs, functions, stateful, places = {}, {}, set(), {}
    for path in files:
        opener = gzip.open if path.endswith(".gz") else open
        cell = pin = None
        with opener(path, "rt") as lib:
            for line in lib:
                m = re.match(r"\s*(cell|pin|bus)\s*\(\s*\"?([^\")\s]+)\"?\s*\)", line)
                if m:
                    if m.group(1) == "cell":
                        cell, pin = m.group(2), None
                        outputs.setdefault(cell, set())
                        places[cell] = path
                    else:
                        pin = re.sub(r"\[\d+\]$", "", m.group(2))
                    continue
                if cell and re.match(r"\s*(ff|latch|statetable)\s*\(", line):
                    stateful.add(cell)
                if cell and pin and re.match(r"\s*function\s*:", line):
                    functions.setdefault(cell, set()).add(pin)
                if cell and pin and re.match(r"\s*direction\s*:\s*\"?output", line):
                    outputs[cell].add(pin)
    logic = {cell: places[cell] for cell, pins in outputs.items()
             if pins and cell not in stateful and pins <= functions.get(cell, set())}
    return outputs, logic


class Module:
    """Ports, widths and instances of one netlist module, bit by bit."""

    def __init__(self, text):
        self.text = text
        header_end = text.index(";")
        self.order = [p.strip() for p in text[text.index("(") + 1:text.rindex(")", 0, header_end)].split(",")]
        self.ports = {}
        self.widths = {}
        for m in STATEMENT_RE.finditer(text):
            kind, msb, lsb, name = m.group(1), m.group(2), m.group(3), m.group(4).strip()
            if msb is not None:
                self.widths[name] = (int(msb), int(lsb))
            if kind != "wire":
                self.ports[name] = kind
        self.instances = []
        for m in INSTANCE_RE.finditer(text):
            kind = m.group(2)
            if kind in ("module", "input", "output", "wire", "inout", "assign"):
                continue
            end = closing(text, m.end())
            pins = {}
            for p in PIN_RE.finditer(text, m.end(), end):
                close = closing(text, p.end())
                pins[p.group(1)] = (text[p.end():close], p.end(), close)
            self.instances.append((kind, m.group(3).strip(), pins, m.end(), end))

    def bits(self, expr):
        """The bits of an expression as (name, index), most significant first; None for a constant."""
        result = []
        for item in split_items(expr):
            if not item:
                continue
            if re.match(r"^\d*'[bBhHdD]", item):
                m = re.match(r"^(\d+)'", item)
                result += [None] * (int(m.group(1)) if m else 1)
                continue
            m = ITEM_RE.match(item)
            if not m:
                raise RuntimeError(f"unread connection {item}")
            name = m.group(1)
            if m.group(2) is not None and m.group(3) is None:
                result.append((name, int(m.group(2))))
            elif m.group(2) is not None or name in self.widths:
                msb, lsb = (int(m.group(2)), int(m.group(3))) if m.group(2) is not None else self.widths[name]
                step = -1 if msb >= lsb else 1
                result += [(name, i) for i in range(msb, lsb + step, step)]
            else:
                result.append((name, None))
        return result

    def port_bits(self, name):
        if name in self.widths:
            msb, lsb = self.widths[name]
            step = -1 if msb >= lsb else 1
            return [(name, i) for i in range(msb, lsb + step, step)]
        return [(name, None)]


def render(bit):
    """A bit as Verilog text."""
    if bit is None:
        return "1'b0"
    name, index = bit
    if name.startswith("\\"):
        name += " "
    return name if index is None else f"{name}[{index}]"


def ranges(bits):
    """Bits as short text, runs of one vector joined."""
    runs = []
    for name, index in bits:
        if runs and runs[-1][0] == name and index is not None and runs[-1][2] is not None \
                and runs[-1][2] - 1 == index:
            runs[-1][2] = index
        else:
            runs.append([name, index, index])
    return ", ".join(name if high is None else f"{name}[{high}]" if high == low else f"{name}[{high}:{low}]"
                     for name, high, low in runs)


def wrap(text, top, module, unread):
    """The module renamed, under a wrapper of its name whose unread output bits are zero."""
    text = re.sub(rf"^module\s+{re.escape(top)}\s*\(", f"module {top}_core (", text, count=1, flags=re.M)
    lines = [f"module {top} (" + ", ".join(module.order) + ");"]
    for port in module.order:
        width = "[%d:%d] " % module.widths[port] if port in module.widths else ""
        lines.append(f"  {module.ports[port]} {width}{port};")
    wrapped = sorted({port for port, _ in unread})
    for port in wrapped:
        width = "[%d:%d] " % module.widths[port] if port in module.widths else ""
        lines.append(f"  wire {width}{port}_core;")
    links = ", ".join(f".{port}({port}_core)" if port in wrapped else f".{port}({port})" for port in module.order)
    lines.append(f"  {top}_core u_core ({links});")
    for port in wrapped:
        bits = ", ".join("1'b0" if bit in unread else render((f"{port}_core", bit[1]))
                         for bit in module.port_bits(port))
        lines.append(f"  assign {port} = {{{bits}}};")
    lines.append("endmodule")
    return text + "\n" + "\n".join(lines) + "\n"


class NewPin(RuntimeError):
    """A new input pin of a kept instance that copies no other pin of it."""

    def __init__(self, name, pin, kind):
        super().__init__(f"instance {name} has the new pin {pin}, which copies no other pin")
        self.kind = kind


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
        self.notes = {}
        self.details = {}
        self.cache = {}
        self.reads = {}
        self.outputs, self.logic = liberty_cells(args.lib)
        self.gates = {}
        self.synthesized = {}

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

    def parsed(self, name):
        if name not in self.cache:
            module = Module(self.netlist[name])
            loads, drivers, kept_loads = set(), {}, {}
            for port, kind in module.ports.items():
                if kind != "input":
                    loads.update(module.port_bits(port))
            for kind, inst, pins, _, _ in module.instances:
                if kind in self.outputs:
                    outs = self.outputs[kind]
                elif kind in self.netlist:
                    outs = {p for p, d in self.parsed(kind)[0].ports.items() if d == "output"}
                else:
                    outs = None
                for pin, (expr, _, _) in pins.items():
                    bits = module.bits(expr)
                    # a pin of unknown direction counts as both, so that nothing is taken as unread
                    if outs is None or pin in outs:
                        for bit in bits:
                            drivers[bit] = (kind, pins)
                    if outs is not None and pin in outs:
                        continue
                    if kind in self.netlist:
                        # an input of a kept module is a load only if that module reads the bit
                        for position, bit in enumerate(bits):
                            if bit:
                                kept_loads.setdefault(bit, []).append((kind, pin, position))
                    else:
                        loads.update(b for b in bits if b)
            # a port taken back from a kept instance above is a wire assigned from the bit it
            # copies, and a pin below may copy it in turn, so the assignment counts as a buffer and
            # its source as read
            for m in ASSIGN_RE.finditer(module.text):
                target, invert, source = m.group(1), m.group(2), m.group(3)
                try:
                    target_bits, source_bits = module.bits(target), module.bits(source)
                except RuntimeError:
                    continue
                if len(target_bits) == 1 and len(source_bits) == 1 and target_bits[0] is not None \
                        and source_bits[0] is not None and target_bits[0] not in drivers:
                    drivers[target_bits[0]] = ("INV" if invert else "BUF", {"A": (source, 0, 0)})
                    loads.add(source_bits[0])
            self.cache[name] = (module, loads, drivers, kept_loads)
        return self.cache[name]

    def read(self, name, bit):
        """Whether a net of a netlist module has a load there or in the kept modules below."""
        key = (name, bit)
        if key not in self.reads:
            _, loads, _, kept_loads = self.parsed(name)
            self.reads[key] = bit in loads
            for kind, pin, position in kept_loads.get(bit, []):
                port_bits = self.parsed(kind)[0].port_bits(pin)
                if position >= len(port_bits) or self.read(kind, port_bits[position]):
                    self.reads[key] = True
        return self.reads[key]

    def parents(self, net_module):
        """(parent module, instance) for every instance of a netlist module."""
        found = []
        pattern = re.compile(rf"^\s*{re.escape(net_module)}\s", re.M)
        for name, text in self.netlist.items():
            if name != net_module and pattern.search(text):
                module = self.parsed(name)[0]
                found += [(name, inst) for inst in module.instances if inst[0] == net_module]
        return found

    def root(self, module, drivers, bit):
        """The net behind a chain of buffers and inverters, and whether the chain inverts."""
        inverted = False
        seen = set()
        while bit in drivers and bit not in seen:
            seen.add(bit)
            kind, pins = drivers[bit]
            if re.match(r"(BUF|HB)", kind):
                pass
            elif re.match(r"INV", kind):
                inverted = not inverted
            else:
                break
            source = module.bits(pins["A"][0]) if "A" in pins else []
            if len(source) != 1 or source[0] is None:
                break
            bit = source[0]
        return bit, inverted

    def copied_pin(self, parent, inst, pin):
        """The pin bit of the same instance that a new input pin copies, through buffers and
        inverters of the parent or as a proved equal function there, as (pin, position, inverted,
        how, net), or None. A net is given where the pin bit must be connected to it first."""
        module, _, drivers, _ = self.parsed(parent)
        kind, name, pins, _, _ = inst
        bits = module.bits(pins[pin][0])
        if len(bits) != 1 or bits[0] is None:
            return None
        target = self.root(module, drivers, bits[0])
        child = self.parsed(kind)[0]
        others = []
        for other, (expr, _, _) in sorted(pins.items()):
            if other == pin or child.ports.get(other) != "input":
                continue
            for position, bit in enumerate(module.bits(expr)):
                if bit is None:
                    continue
                source, inverted = self.root(module, drivers, bit)
                if source == target[0]:
                    return other, position, inverted != target[1], "copy", None
                others.append((other, position, bit))
        return self.proved_pin(parent, bits[0], others) or self.moved_pin(parent, inst, bits[0], others)

    def cone(self, parent, bit):
        """The logic cells behind a net of a netlist module and the nets where the cone is cut,
        at registers, macros, kept instances and ports, or None past CONE_CELLS cells."""
        module = self.parsed(parent)[0]
        if parent not in self.gates:
            self.gates[parent] = {}
            for index, (kind, _, pins, _, _) in enumerate(module.instances):
                if kind in self.logic:
                    for pin in self.outputs[kind] & set(pins):
                        self.gates[parent].update((out, index) for out in module.bits(pins[pin][0]) if out)
        gates = self.gates[parent]
        cells, cut, stack = set(), set(), [bit]
        while stack:
            net = stack.pop()
            if net not in gates:
                cut.add(net)
            elif gates[net] not in cells:
                cells.add(gates[net])
                if len(cells) > CONE_CELLS:
                    return None
                kind, _, pins, _, _ = module.instances[gates[net]]
                for pin, (expr, _, _) in pins.items():
                    if pin not in self.outputs[kind]:
                        stack += [b for b in module.bits(expr) if b]
        return cells, cut

    def proved_pin(self, parent, bit, others):
        """The first of the other pin bits whose net a SAT proof shows equal to bit, or its
        inverse, as a function of the cut nets of both cones, tried in order of shared cut nets."""
        target = self.cone(parent, bit)
        if target is None:
            return None
        ranked = []
        for other, position, net in others:
            found = self.cone(parent, net)
            if found and found[1] & target[1]:
                ranked.append((-len(found[1] & target[1]), len(found[1] ^ target[1]), other, position, net, found))
        for _, _, other, position, net, found in sorted(ranked, key=lambda r: r[:4])[:PROOF_TRIES]:
            for inverted in (False, True):
                if self.prove_equal(parent, bit, net, target[0] | found[0], inverted):
                    return other, position, inverted, "proved", None
        return None

    def moved_pin(self, parent, inst, bit, others):
        """An input bit that the kept module no longer reads and whose net in the synthesized
        netlist a SAT proof shows equal to the new pin's net, or its inverse, as in copied_pin.

        The layout can move every load of a port bit onto the new pin and drop the bit's driver.
        Connecting a bit that the module does not read to any net is harmless, so the bit is given
        its net of the synthesized netlist back, and the parent's own proof checks that net."""
        if not self.args.synthesized:
            return None
        if parent not in self.synthesized:
            text = open(self.args.synthesized).read()
            start = re.search(rf"^module\s+{re.escape(parent)}\s*\(", text, re.M)
            self.synthesized[parent] = start and Module(text[start.start():text.index("endmodule", start.start())])
        synthesized = self.synthesized[parent]
        kind, name, _, _, _ = inst
        old = [i for i in synthesized.instances if i[1] == name] if synthesized else []
        target = self.cone(parent, bit)
        if len(old) != 1 or target is None:
            return None
        child = self.parsed(kind)[0]
        for other, position, _ in others:
            if other not in old[0][2] or self.read(kind, child.port_bits(other)[position]):
                continue
            nets = synthesized.bits(old[0][2][other][0])
            net = nets[position] if len(nets) == len(child.port_bits(other)) else None
            found = None
            if net in self.gates[parent]:
                found = self.cone(parent, net)
            elif net and self.parsed(parent)[0].ports.get(net[0]) == "input":
                # an input port bit of the parent, whose name the layout keeps, is a cone of its own
                found = (set(), {net})
            for inverted in (False, True):
                if found and self.prove_equal(parent, bit, net, target[0] | found[0], inverted):
                    return other, position, inverted, "moved", net
        return None

    def prove_equal(self, parent, first, second, cells, inverted):
        """Whether a SAT proof in Yosys shows two nets of the parent equal, or inverse, over the
        given logic cells with every other net free."""
        module = self.parsed(parent)[0]
        names = {}

        def net(bit):
            return names.setdefault(bit, f"n{len(names)}")

        body, files = [], set()
        for index in sorted(cells):
            kind, _, pins, _, _ = module.instances[index]
            files.add(self.logic[kind])
            links = []
            for pin, (expr, _, _) in sorted(pins.items()):
                bits = module.bits(expr)
                links.append(f".{pin}({net(bits[0]) if bits and bits[0] else expr.strip()})")
            body.append(f"  {kind} g{index} ({', '.join(links)});")
        net(first), net(second)
        driven = {b for b, i in self.gates[parent].items() if i in cells}
        inputs = [name for bit, name in names.items() if bit not in driven]
        text = ["module cone (" + ", ".join(inputs + ["same"]) + ");", "  output same;"]
        text += [f"  input {name};" for name in inputs]
        text += [f"  wire {name};" for bit, name in names.items() if bit in driven]
        text += body + [f"  assign same = {names[first]} {'^' if inverted else '~^'} {names[second]};",
                        "endmodule"]
        folder = os.path.join(self.args.work, "pins")
        os.makedirs(folder, exist_ok=True)
        path = os.path.join(folder, "_".join(clean(render(b)) for b in (first, second)) + f"_{int(inverted)}")
        open(path + ".v", "w").write("\n".join(text) + "\n")
        script = [f"read_liberty -ignore_miss_func {lib}" for lib in sorted(files)]
        script += [f"read_verilog {path}.v", "hierarchy -top cone", "flatten",
                   "sat -prove same 1 -verify -timeout 120"]
        with open(path + ".log", "w") as log:
            try:
                code = subprocess.run(["yosys", "-p", "; ".join(script)], stdout=log, stderr=subprocess.STDOUT,
                                      timeout=300).returncode
            except (OSError, subprocess.TimeoutExpired):
                return False
        return code == 0

    def drop_new_ports(self, net_module, box_ports, ref_types):
        """Takes back the input ports that layout gave a kept instance beyond those of its box,
        where each copies another input bit of the same instance through buffers or inverters or
        is proved equal to one."""
        module = self.parsed(net_module)[0]
        edits, notes = [], []
        found = {}
        for kind, name, pins, _, _ in module.instances:
            if name not in ref_types:
                continue
            for pin in sorted(set(pins) - box_ports[ref_types[name]]):
                child = self.parsed(kind)[0]
                places = self.parents(kind)
                copies = {self.copied_pin(parent, inst, pin) for parent, inst in places}
                copy = copies.pop() if len(copies) == 1 else None
                if copy and copy[3] == "moved" and len(places) > 1:
                    copy = None
                if child.ports.get(pin) != "input" or pin in child.widths or copy is None:
                    raise NewPin(name, pin, kind)
                found[(name, pin)] = copy
        for kind, name, pins, open_at, close_at in module.instances:
            if name not in ref_types:
                continue
            new = sorted(set(pins) - box_ports[ref_types[name]])
            moved = {}
            for pin in new:
                child = self.parsed(kind)[0]
                other, position, inverted, how, net = found[(name, pin)]
                source = render(child.port_bits(other)[position])
                self.retire_port(kind, pin, ("~" if inverted else "") + source)
                note = f"new pin {name}.{pin} = {'~' if inverted else ''}{source}"
                if how == "proved":
                    note += " (proved equal in the parent by a Yosys SAT proof)"
                if how == "moved":
                    bits = module.bits(moved.get(other, pins[other][0]))
                    if None in bits:
                        raise RuntimeError(f"instance {name} has a constant in {other}, which takes the new pin {pin}")
                    bits[position] = net
                    moved[other] = "{" + ", ".join(render(b) for b in bits) + "}"
                    note += (f" ({name}.{source} was not read and had no driver, and is connected again to"
                             f" {render(net)}, which a Yosys SAT proof shows equal to the new pin's net)")
                notes.append((note, note))
            if new:
                links = ",\n    ".join(f".{pin}({moved.get(pin, expr)})" for pin, (expr, _, _) in pins.items()
                                     if pin not in new)
                edits.append((open_at, close_at, links))
        if edits:
            text = module.text
            for begin, end, replacement in sorted(edits, reverse=True):
                text = text[:begin] + replacement + text[end:]
            self.netlist[net_module] = text
            self.cache.pop(net_module, None)
            self.reads.clear()
        return notes

    def retire_port(self, net_module, port, source):
        """Turns an input port of a netlist module into a wire that copies source."""
        module = self.parsed(net_module)[0]
        text = module.text
        header_end = text.index(";")
        ports = [p for p in module.order if p != port]
        header = f"module {MODULE_RE.match(text).group(1)} (" + ",\n    ".join(ports) + ");"
        body = re.sub(rf"^(\s*)input\s+{re.escape(port)}\s*;", rf"\1wire {port};", text[header_end + 1:],
                      count=1, flags=re.M)
        body = body[:body.rindex("endmodule")] + f" assign {port} = {source};\nendmodule\n"
        self.netlist[net_module] = header + body
        self.cache.pop(net_module, None)
        self.reads.clear()

    def unread_outputs(self, net_module):
        """Output bits whose nets have no load at every instance of the module."""
        module = self.parsed(net_module)[0]
        outputs = {bit for port, kind in module.ports.items() if kind == "output"
                    for bit in module.port_bits(port)}
        parents = self.parents(net_module) if outputs else []
        if not parents:
            return []
        unread = []
        for port in sorted({port for port, _ in outputs}):
            port_bits = module.port_bits(port)
            readers = set()
            for parent, (_, _, pins, _, _) in parents:
                if port not in pins:
                    continue
                parent_bits = self.parsed(parent)[0].bits(pins[port][0])
                if len(parent_bits) != len(port_bits):
                    readers.update(port_bits)
                    continue
                readers.update(bit for bit, net in zip(port_bits, parent_bits)
                               if bit in outputs and net is not None and self.read(parent, net))
            unread += [bit for bit in port_bits if bit in outputs and bit not in readers]
        return unread

    def unread_box_inputs(self, net_module, ref_types):
        """Instance to pin to the positions of input bits that the kept module does not read."""
        module = self.parsed(net_module)[0]
        found = {}
        for kind, name, pins, _, _ in module.instances:
            if name not in ref_types:
                continue
            child = self.parsed(kind)[0]
            for pin, (expr, _, _) in pins.items():
                if child.ports.get(pin) != "input":
                    continue
                port_bits = child.port_bits(pin)
                bits = module.bits(expr)
                if len(bits) != len(port_bits):
                    continue
                for position, (port_bit, bit) in enumerate(zip(port_bits, bits)):
                    if not self.read(kind, port_bit):
                        found.setdefault(name, {}).setdefault(pin, []).append(position)
        return found

    def candidate(self, folder, net_module, joined=()):
        """The netlist module, its kept instances given the box names of the reference.

        Layout removes logic whose outputs nothing reads, also behind the ports of a kept module,
        and may drive a bit that nothing reads with any value. An output bit is left out on both
        sides when its net has no load at every instance of the module, and an input bit of a
        kept instance is tied low on both sides when that module does not read it.
        """
        ref = open(os.path.join(folder, "in/ref.v")).read()
        boxes_file = os.path.join(folder, "in/ref.v.boxes")
        boxes_text = open(boxes_file).read()
        box_names = set(MODULE_RE.findall(boxes_text))
        box_ports = {m.group(1): set(p.strip() for p in m.group(2).split(","))
                     for m in re.finditer(r"^module\s+(\S+?)\s*\(([^)]*)\)", boxes_text, re.M)}
        ref_types = instances(ref, box_names)
        net_types = instances(self.netlist[net_module], set(self.netlist))
        net_types = {inst: kind for inst, kind in net_types.items() if kind not in joined}
        missing = sorted(set(ref_types) - set(net_types))
        extra = sorted(set(net_types) - set(ref_types))
        if missing or extra:
            raise RuntimeError(f"kept instances differ: reference only {missing}, netlist only {extra}")

        notes = self.drop_new_ports(net_module, box_ports, ref_types)
        module = self.parsed(net_module)[0]
        text = module.text

        # inputs of kept instances that they do not read
        unread_inputs = self.unread_box_inputs(net_module, ref_types)
        edits = []
        for kind, name, pins, _, _ in module.instances:
            for pin, positions in sorted(unread_inputs.get(name, {}).items()):
                expr, start, close = pins[pin]
                bits = module.bits(expr)
                for position in positions:
                    bits[position] = None
                edits.append((start, close, "{" + ", ".join(render(b) for b in bits) + "}"))
                child = self.parsed(kind)[0]
                notes.append((f"{name}.{pin} {len(positions)} of {len(bits)} bits not read",
                              f"{name}.{ranges([child.port_bits(pin)[p] for p in positions])} not read"))
                ref = self.tie_ref_pin(ref, ref_types[name], name, pin, positions, boxes_text)
        for start, close, replacement in sorted(edits, reverse=True):
            text = text[:start] + replacement + text[close:]

        # outputs that no instance reads
        unread = self.unread_outputs(net_module)
        for port in sorted({port for port, _ in unread}):
            bits = [bit for bit in unread if bit[0] == port]
            notes.append((f"{port} {len(bits)} of {len(module.port_bits(port))} bits not read",
                          f"{ranges(bits)} not read"))

        def retype(m):
            name = m.group(3).strip()
            if name in ref_types:
                return f"{m.group(1)}{ref_types[name]} {name} ("
            return m.group(0)

        text = INSTANCE_RE.sub(retype, text)
        # the module under proof takes a plain name, since the layout may escape it
        text = MODULE_RE.sub(lambda m: f"module {clean(net_module)} (", text, count=1)
        rtl_top = MODULE_RE.findall(ref)[0]
        if unread:
            text = wrap(text, clean(net_module), module, unread)
            ref = wrap(ref, rtl_top, module, unread)
        # netlist modules proved together with this one, whose instances the reference builds in
        for kind in sorted(set(instances(module.text, set(self.netlist)).values())):
            if kind in joined:
                text += "\n" + self.netlist[kind]
                notes.append((f"{kind.lstrip(chr(92))} proved within it", f"{kind} proved within it"))
        open(os.path.join(folder, "in/net.v"), "w").write(text)
        open(os.path.join(folder, "in/ref.v"), "w").write(ref)
        if notes:
            self.notes[net_module] = "; ".join(short for short, _ in notes)
            self.details[net_module] = [full for _, full in notes]
            with open(os.path.join(folder, "left_out.txt"), "w") as out:
                out.write("\n".join(self.details[net_module]) + "\n")
        return ref_types, net_types

    def tie_ref_pin(self, ref, box, inst, pin, positions, boxes_text):
        """The reference with the given bits of an instance pin tied low."""
        box_text = re.search(rf"^module\s+{re.escape(box)}\s*\(.*?^endmodule", boxes_text, re.M | re.S).group(0)
        m = re.search(rf"^\s*input\s*(?:\[(\d+):(\d+)\])?\s*{re.escape(pin)}\s*;", box_text, re.M)
        msb, lsb = (int(m.group(1)), int(m.group(2))) if m.group(1) else (0, 0)
        width = abs(msb - lsb) + 1
        for match in INSTANCE_RE.finditer(ref):
            if match.group(2) == box and match.group(3).strip() == inst:
                break
        else:
            raise RuntimeError(f"reference has no instance {inst}")
        end = closing(ref, match.end())
        for p in PIN_RE.finditer(ref, match.end(), end):
            if p.group(1) == pin:
                break
        else:
            raise RuntimeError(f"reference instance {inst} has no pin {pin}")
        close = closing(ref, p.end())
        if width == 1:
            return ref[:p.end()] + "1'b0" + ref[close:]
        wire = f"unread_{len(re.findall('unread_', ref))}"
        step = -1 if msb >= lsb else 1
        bits = ", ".join("1'b0" if position in positions else f"{wire}_all[{index}]"
                         for position, index in enumerate(range(msb, lsb + step, step)))
        declare = (f"  wire [{msb}:{lsb}] {wire}_all;\n  wire [{msb}:{lsb}] {wire};\n"
                   f"  assign {wire}_all = {ref[p.end():close]};\n  assign {wire} = {{{bits}}};\n")
        start = match.start() + len(match.group(1))
        return ref[:start] + declare + ref[start:p.end()] + wire + ref[close:]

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
        if rtl_module in self.args.rule_off:
            lines.append("control_rule: off")
        if self.args.hints:
            lines.append("hints: ['in/stages']")
        open(os.path.join(folder, "job.yaml"), "w").write("\n".join(lines) + "\n")

    def prepare(self, net_module, rtl_module, params, path):
        """Writes the reference, candidate and job of one module, then those below it."""
        folder = os.path.join(self.args.work, clean(net_module))
        if os.path.isdir(folder):
            return
        joined = set()
        while True:
            shutil.rmtree(os.path.join(folder, "in"), ignore_errors=True)
            os.makedirs(os.path.join(folder, "in"))
            if self.reference(folder, rtl_module, params, sorted(set(self.kept.values()))) != 0:
                self.rows.append((path, net_module, 0, "reference refused", 0.0))
                self.failed = True
                return
            tops = MODULE_RE.findall(open(os.path.join(folder, "in/ref.v")).read())
            rtl_top = tops[0] if tops else rtl_module
            try:
                self.build_in(folder, net_module, joined)
                ref_types, net_types = self.candidate(folder, net_module, joined)
                break
            except NewPin as why:
                # A kept module without kept modules of its own whose new pin matches none of its
                # pins is proved within its parent. Only the instances of that netlist module are
                # built into the reference, and the other instances of its RTL module stay boxes.
                inner = instances(self.netlist[why.kind], set(self.netlist))
                if why.kind in joined or inner or self.kept.get(why.kind) is None:
                    self.rows.append((path, net_module, 0, str(why), 0.0))
                    self.failed = True
                    return
                joined.add(why.kind)
            except RuntimeError as why:
                self.rows.append((path, net_module, 0, str(why), 0.0))
                self.failed = True
                return
        if self.args.hints:
            shutil.copytree(self.args.hints, os.path.join(folder, "in/stages"), copy_function=os.link)
        self.job(folder, rtl_top, net_module, rtl_module)
        self.jobs.append((path, net_module, folder))
        boxes = box_parameters(os.path.join(folder, "in/ref.v.boxes"))
        for inst, box in sorted(ref_types.items()):
            child_rtl, child_params = boxes.get(box, (box, []))
            self.prepare(net_types[inst], child_rtl, child_params, f"{path}.{inst}")

    def build_in(self, folder, net_module, joined):
        """Puts the RTL module of each instance of a joined netlist module into the reference in
        place of its box, under a name of its own, with the parameters of the box."""
        if not joined:
            return
        path = os.path.join(folder, "in/ref.v")
        ref = open(path).read()
        boxes_file = os.path.join(folder, "in/ref.v.boxes")
        ref_types = instances(ref, set(MODULE_RE.findall(open(boxes_file).read())))
        boxes = box_parameters(boxes_file)
        net_types = instances(self.netlist[net_module], set(self.netlist))
        added = []
        for inst, kind in sorted(net_types.items()):
            if kind not in joined:
                continue
            if inst not in ref_types:
                raise RuntimeError(f"reference has no box at {inst}, which {kind} takes")
            box = ref_types[inst]
            child_rtl, child_params = boxes.get(box, (box, []))
            place = os.path.join(folder, "in", "built_in", clean(inst))
            os.makedirs(os.path.join(place, "in"))
            if self.reference(place, child_rtl, child_params, sorted(set(self.kept.values()))) != 0:
                raise RuntimeError(f"reference of {inst} refused")
            text = open(os.path.join(place, "in/ref.v")).read()
            if len(MODULE_RE.findall(text)) != 1:
                raise RuntimeError(f"reference of {inst} holds more than one module")
            name = f"{clean(box)}_at_{clean(inst)}"
            added.append(MODULE_RE.sub(lambda m: f"module {name}(", text, count=1))

            def retype(m, inst=inst, box=box, name=name):
                if m.group(2) == box and m.group(3).strip() == inst:
                    return f"{m.group(1)}{name} {m.group(3)}("
                return m.group(0)

            ref = INSTANCE_RE.sub(retype, ref)
        open(path, "w").write(ref + "".join("\n" + text for text in added))

    def cells(self, net_module):
        text = self.netlist[net_module]
        return sum(1 for m in INSTANCE_RE.finditer(text) if m.group(2) not in self.netlist
                   and m.group(2) not in ("module", "input", "output", "wire", "inout", "assign"))

    def prove(self, job):
        path, net_module, folder = job
        if self.cells(net_module) > LARGE_CELLS:
            free_gb = shutil.disk_usage(folder).free // 2**30
            with open(os.path.join(folder, "job.yaml"), "a") as job_file:
                job_file.write(f"budget_cert_gb: {max(1, free_gb - DISK_RESERVE_GB)}\n")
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
        jobs = sorted(self.jobs, key=lambda j: -self.cells(j[1]))
        large = [j for j in jobs if self.cells(j[1]) > LARGE_CELLS]
        others = [j for j in jobs if j not in large]
        with concurrent.futures.ThreadPoolExecutor(self.args.parallel) as pool:
            futures = [pool.submit(self.prove, j) for j in others]
            results = [self.prove(j) for j in large] + [f.result() for f in futures]
        for path, module, cells, verdict, seconds, code in results:
            if code != 0:
                self.failed = True
            self.rows.append((path, module, cells, verdict, seconds))
        self.rows.sort()
        self.log(f"{'module':<28} {'instance':<44} {'cells':>8} {'result':<18} {'time (s)':>8}  left out")
        for path, module, cells, verdict, seconds in self.rows:
            note = self.notes.get(module, "")
            self.log(f"{module:<28} {path:<44} {cells:>8} {verdict:<18} {seconds:>8.0f}  {note}".rstrip())
        for module in sorted(self.details):
            for line in self.details[module]:
                self.log(f"left out of {module}: {line}")
        summary = {"proofs": len(self.rows), "failed": self.failed,
                   "rows": [dict(zip(("instance", "module", "cells", "result", "seconds"), r),
                                 left_out=self.details.get(r[1], [])) for r in self.rows]}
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
    parser.add_argument("--synthesized", help="the synthesized netlist, by default 1_2_yosys.v beside --netlist")
    parser.add_argument("--rule-off", action="append", default=[])
    parser.add_argument("--budget", type=int, default=1200)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--parallel", type=int, default=4)
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()
    args.work = os.path.abspath(args.work)
    beside = os.path.join(os.path.dirname(os.path.abspath(args.netlist)), "1_2_yosys.v")
    if args.synthesized is None and os.path.exists(beside):
        args.synthesized = beside
    args.sources = [os.path.abspath(s) for s in args.sources]
    sys.exit(Prover(args).run())


if __name__ == "__main__":
    main()
