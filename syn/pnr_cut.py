# SHELL OF A UNIT
# Run inside Yosys (yosys -q -y syn/pnr_cut.py), with its inputs in the
# environment. It turns a netlist whose sub-units are black boxes into the
# unit's own logic alone, its shell, whose ports include the pins of those
# boxes: a box's inputs become outputs of the shell and its outputs inputs.
# Each sub-unit is laid out on its own, so the shell is what the layout of its
# sub-units leaves out.
#
# TMO_CUT_MODE   cut: the synthesized netlist into the shell for layout.
#                ref: the equivalence reference into the shell's reference.
#                restore: the routed shell back to the reference's ports.
# TMO_CUT_TOP    the unit's module
# TMO_CUT_IN     the netlist or reference to read
# TMO_CUT_BOXES  the ports of the boxes (the .boxes file of the reference)
# TMO_CUT_OUT    the file to write
# TMO_CUT_RECORD the ports that the cut left out (written by cut, read by
#                restore)
# TMO_CUT_BUFFER the buffer cell and its pins, for the ports that share a net
#
# A box's clock pin is left out, because the shell's clock reaches the
# sub-unit outside it. An output of the shell whose every bit is a bit of
# an input or a constant is a wire and holds no logic of the unit, so cut
# leaves it out of the layout, and an input that then feeds nothing goes too.
# The record keeps both, and restore puts them back on the routed netlist as
# the same wires, so that the proof compares every pin of every box.
import json
import os
import re
import sys
import tempfile

from pyosys import libyosys as ys


def env(name):
    value = os.environ.get(name, "")
    if value == "":
        sys.exit("pnr_cut: %s is not set" % name)
    return value


def run(design, command):
    ys.run_pass(command, design)


def port_name(name):
    # A legal simple name: the exposed pins are named after the hierarchy of
    # the instance, with dots and brackets.
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def to_json(design, folder):
    path = os.path.join(folder, "design.json")
    run(design, "write_json " + path)
    with open(path) as handle:
        return json.load(handle)


def from_json(data, folder, top):
    path = os.path.join(folder, "edited.json")
    with open(path, "w") as handle:
        json.dump(data, handle)
    design = ys.Design()
    run(design, "read_json " + path)
    run(design, "hierarchy -top " + top)
    return design


def read_boxed(path, boxes, top):
    design = ys.Design()
    run(design, "read_verilog -lib " + boxes)
    run(design, "read_verilog " + path)
    run(design, "hierarchy -top " + top)
    return design


def evert(design, top):
    # Every instance of a box: turn its pins into ports.
    module = design.top_module()
    box_types = set()
    for _, cell in list(module.cells_.items()):
        box = design.module(cell.type)
        if box is None or not box.get_blackbox_attribute():
            continue
        box_types.add(cell.type.str())
    if not box_types:
        sys.exit("pnr_cut: %s holds no box" % top)
    selection = " ".join("t:" + name.lstrip("\\").replace("$", "\\$") for name in sorted(box_types))
    run(design, "expose -evert -sep __ " + selection)
    run(design, "opt_clean")
    return len(box_types)


def rename_ports(data, top):
    module = data["modules"][top]
    # The clock pins of the boxes
    clock = module["ports"].get("clk", {"bits": []})["bits"]
    for name, port in list(module["ports"].items()):
        if name.endswith("__clk") and port["direction"] == "output":
            if any(bit not in clock and not isinstance(bit, str) for bit in port["bits"]):
                sys.exit("pnr_cut: box clock %s is not the clock" % name)
            del module["ports"][name]
    renamed = {}
    for name, port in module["ports"].items():
        new = port_name(name)
        if new in renamed:
            sys.exit("pnr_cut: ports %s and %s get one name" % (renamed[new][0], name))
        renamed[new] = (name, port)
    module["ports"] = {new: port for new, (_, port) in renamed.items()}
    names = module["netnames"]
    for new, (old, _) in renamed.items():
        if new != old and old in names:
            names[new] = names.pop(old)
    return data


def wire_ports(module):
    # Outputs whose every bit is an input bit or a constant
    inputs = {}
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            for index, bit in enumerate(port["bits"]):
                inputs[bit] = (name, index)
    wires = {}
    for name, port in module["ports"].items():
        if port["direction"] != "output":
            continue
        sources = []
        for bit in port["bits"]:
            if isinstance(bit, str):
                sources.append(["const", bit])
            elif bit in inputs:
                sources.append(["port", inputs[bit][0], inputs[bit][1]])
            else:
                sources = None
                break
        if sources is not None:
            wires[name] = sources
    return wires


def loads(module):
    # Bits read by a cell or by an output that stays
    read = set()
    for cell in module["cells"].values():
        directions = cell.get("port_directions", {})
        for pin, bits in cell["connections"].items():
            if directions.get(pin, "input") != "output":
                read.update(bit for bit in bits if not isinstance(bit, str))
    for port in module["ports"].values():
        if port["direction"] == "output":
            read.update(bit for bit in port["bits"] if not isinstance(bit, str))
    return read


def free_bit(module):
    # The first net number that no net, port or cell pin of the module uses
    used = set()
    for net in module["netnames"].values():
        used.update(bit for bit in net["bits"] if not isinstance(bit, str))
    for port in module["ports"].values():
        used.update(bit for bit in port["bits"] if not isinstance(bit, str))
    for cell in module["cells"].values():
        for bits in cell["connections"].values():
            used.update(bit for bit in bits if not isinstance(bit, str))
    return max(used, default=1) + 1


def buffer_shared(module, buffer):
    # The layout and the proof read no assign, and an alias between two ports
    # reads as two drivers: an output bit that is also a bit of an input or of
    # an earlier output gets a buffer of its own.
    cell_type, in_pin, out_pin = buffer.split()
    next_bit = free_bit(module)
    taken = set()
    for port in module["ports"].values():
        if port["direction"] == "input":
            taken.update(bit for bit in port["bits"] if not isinstance(bit, str))
    count = 0
    for name in sorted(module["ports"]):
        port = module["ports"][name]
        if port["direction"] != "output":
            continue
        bits = list(port["bits"])
        for index, bit in enumerate(bits):
            if isinstance(bit, str):
                continue
            if bit in taken:
                while "tmo_cut_buf_%d" % count in module["cells"]:
                    count += 1
                module["cells"]["tmo_cut_buf_%d" % count] = {
                    "hide_name": 0, "type": cell_type, "parameters": {}, "attributes": {},
                    "port_directions": {in_pin: "input", out_pin: "output"},
                    "connections": {in_pin: [bit], out_pin: [next_bit]}}
                bits[index] = next_bit
                next_bit += 1
            taken.add(bits[index])
        port["bits"] = bits
        module["netnames"][name] = {"hide_name": 0, "bits": bits, "attributes": {}}


def cut(design, top, record_path, buffer):
    with tempfile.TemporaryDirectory() as folder:
        data = rename_ports(to_json(design, folder), top)
        module = data["modules"][top]
        removed_outputs = wire_ports(module)
        for name in removed_outputs:
            del module["ports"][name]
        read = loads(module)
        removed_inputs = {}
        for name, port in list(module["ports"].items()):
            if port["direction"] != "input" or name in ("clk", "rst_n"):
                continue
            if not any(bit in read for bit in port["bits"] if not isinstance(bit, str)):
                removed_inputs[name] = len(port["bits"])
                del module["ports"][name]
        with open(record_path, "w") as handle:
            json.dump({"top": top, "inputs": removed_inputs, "outputs": removed_outputs},
                      handle, indent=1, sort_keys=True)
        kept = list(module["ports"].values())
        print("pnr_cut: %s keeps %d input and %d output bits, leaves out %d and %d"
              % (top, sum(len(p["bits"]) for p in kept if p["direction"] == "input"),
                 sum(len(p["bits"]) for p in kept if p["direction"] == "output"),
                 sum(removed_inputs.values()),
                 sum(len(s) for s in removed_outputs.values())))
        buffer_shared(module, buffer)
        design = from_json(data, folder, top)
    run(design, "opt_clean -purge")
    return design


def restore(design, top, record_path, buffer):
    with open(record_path) as handle:
        record = json.load(handle)
    with tempfile.TemporaryDirectory() as folder:
        data = to_json(design, folder)
        module = data["modules"][top]
        next_bit = free_bit(module)
        for name, width in sorted(record["inputs"].items()):
            if name in module["ports"]:
                sys.exit("pnr_cut: the routed netlist already has port %s" % name)
            bits = list(range(next_bit, next_bit + width))
            next_bit += width
            module["ports"][name] = {"direction": "input", "bits": bits}
            module["netnames"][name] = {"hide_name": 0, "bits": bits, "attributes": {}}
        for name, sources in sorted(record["outputs"].items()):
            if name in module["ports"]:
                sys.exit("pnr_cut: the routed netlist already has port %s" % name)
            bits = []
            for source in sources:
                if source[0] == "const":
                    bits.append(source[1])
                else:
                    port = module["ports"].get(source[1])
                    if port is None or port["direction"] != "input":
                        sys.exit("pnr_cut: input %s of wire %s is missing" % (source[1], name))
                    bits.append(port["bits"][source[2]])
            module["ports"][name] = {"direction": "output", "bits": bits}
            module["netnames"][name] = {"hide_name": 0, "bits": bits, "attributes": {}}
        buffer_shared(module, buffer)
        return from_json(data, folder, top)


def main():
    mode = env("TMO_CUT_MODE")
    top = env("TMO_CUT_TOP")
    source = env("TMO_CUT_IN")
    out = env("TMO_CUT_OUT")
    if mode == "cut":
        design = read_boxed(source, env("TMO_CUT_BOXES"), top)
        count = evert(design, top)
        print("pnr_cut: %s: %d kinds of box cut out" % (top, count))
        design = cut(design, top, env("TMO_CUT_RECORD"), env("TMO_CUT_BUFFER"))
    elif mode == "ref":
        design = read_boxed(source, env("TMO_CUT_BOXES"), top)
        evert(design, top)
        with tempfile.TemporaryDirectory() as folder:
            data = rename_ports(to_json(design, folder), top)
            buffer_shared(data["modules"][top], env("TMO_CUT_BUFFER"))
            design = from_json(data, folder, top)
    elif mode == "restore":
        design = ys.Design()
        run(design, "read_verilog " + source)
        run(design, "hierarchy -top " + top)
        design = restore(design, top, env("TMO_CUT_RECORD"), env("TMO_CUT_BUFFER"))
    else:
        sys.exit("pnr_cut: unknown mode %s" % mode)
    run(design, "write_verilog -noattr -noexpr " + out)


main()
