#!/usr/bin/env python3

import argparse
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw_mutants import locate, read_table  # noqa: E402
from run_mutants import kill_tree  # noqa: E402

# The pair holds the module of the mutated file twice, the original (gold)
# and the mutant (gate), on the same inputs. It starts in the state that an
# asserted reset gives, which the simulator of Yosys writes with every input
# unknown: a register with a reset holds its reset value and any other
# register holds any value. A register without a reset in both copies starts
# at one value that the copies share, and the register whose reset the
# mutant drops starts apart. From there every input, the reset included, is
# free in every clock and every output must agree in every clock.
#
# The engine is complete. Signal correspondence over three clocks (scorr)
# merges the registers that the two copies hold alike, and pdr proves what
# is left. A proof that passes shows that no port can tell the mutant from
# the design after a reset, from any power-up state that the copies share.

ENGINE = "abc scorr -F 3; pdr"


def filelist(root):
    """RTL files and include folders of the design's file list."""
    listing = root / "rtl" / "tmo_dpd.f"
    files, includes = [], []
    for entry in listing.read_text().split():
        if entry.startswith("+incdir+"):
            includes.append((listing.parent / entry[len("+incdir+"):]).resolve())
        elif entry.endswith(".v"):
            files.append((listing.parent / entry).resolve())
    return files, includes


def elaborate(files, includes, module, work):
    """(direction, name, width) of each port, and the files of the module's
    tree, from the elaborated module."""
    script = "read_verilog -sv %s %s; hierarchy -top %s; proc; write_json %s" % (
        " ".join("-I%s" % folder for folder in includes), " ".join(str(f) for f in files),
        module, work / "ports.json")
    result = subprocess.run(["yosys", "-q", "-p", script], cwd=work,
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("prove: the module did not elaborate\n" + result.stderr[-2000:])
    design = json.loads((work / "ports.json").read_text())
    found = design["modules"][module]["ports"]
    port_list = [(port["direction"], name, len(port["bits"])) for name, port in found.items()]

    # Only the files that hold a module of the tree are read for the proof.
    names = {path.name: path for path in files}
    used = set()
    for name, body in design["modules"].items():
        source = body.get("attributes", {}).get("src", "")
        base = Path(source.split(":")[0]).name
        if base not in names:
            sys.exit("prove: no source file for module %s (%s)" % (name, source))
        used.add(base)
    return port_list, [path for path in files if path.name in used]


def miter(module, port_list):
    """The pair, whose agree output is the conjunction of the output
    compares, and the top that asserts it."""
    decl, gold, gate, outputs, top_ports, top_connect = [], [], [], [], [], []
    for direction, name, width in port_list:
        vector = "[%d:0] " % (width - 1) if width > 1 else ""
        if direction == "input":
            decl.append("    input wire %s%s" % (vector, name))
            top_ports.append("    input wire %s%s" % (vector, name))
            top_connect.append("      .%s(%s)" % (name, name))
            gold.append("      .%s(%s)" % (name, name))
            gate.append("      .%s(%s)" % (name, name))
        else:
            decl.append("    output wire %sgold_%s" % (vector, name))
            decl.append("    output wire %sgate_%s" % (vector, name))
            gold.append("      .%s(gold_%s)" % (name, name))
            gate.append("      .%s(gate_%s)" % (name, name))
            outputs.append("(gold_%s == gate_%s)" % (name, name))
    decl.append("    output wire agree")
    top_connect.append("      .agree(agree)")
    pair = """module mutant_pair (
%s
);

  %s gold (
%s
  );

  %s_gate gate (
%s
  );

  assign agree = %s;

endmodule
""" % (",\n".join(decl), module, ",\n".join(gold), module, ",\n".join(gate),
       " &&\n      ".join(outputs))
    top = """module mutant_miter (
%s
);

  wire agree;

  mutant_pair pair (
%s
  );

  always @* assert (agree);

endmodule
""" % (",\n".join(top_ports), ",\n".join(top_connect))
    return pair, top


FLOPS = ("$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
         "$aldffe", "$dffsr", "$dffsre")


def binary(value, width):
    return format(value, "0%db" % width)


def start_state(files, includes, work):
    """The flattened pair in the state that an asserted reset gives, with the
    registers that have no reset in both copies started from one value."""
    script = ("read_verilog -sv -formal %s %s gate.v mutant_pair.sv; prep -top mutant_pair; "
              "flatten; sim -clock clk -resetn rst_n -rstlen 1 -n 0 -w mutant_pair; "
              "write_json pair_reset.json") % (
                  " ".join("-I%s" % folder for folder in includes),
                  " ".join(str(f) for f in files))
    result = subprocess.run(["yosys", "-q", "-l", "pair_reset.log", "-p", script], cwd=work,
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("prove: the pair did not reach its reset state\n" + result.stderr[-2000:])
    design = json.loads((work / "pair_reset.json").read_text())
    pair = design["modules"]["mutant_pair"]

    # Start value and name of every bit
    init, where = {}, {}
    for name, net in sorted(pair["netnames"].items(), key=lambda item: item[1]["hide_name"]):
        value = net["attributes"].get("init", "")
        for index, bit in enumerate(net["bits"]):
            if not isinstance(bit, int):
                continue
            where.setdefault(bit, (name, index))
            if value:
                init.setdefault(bit, value[len(value) - 1 - index])
    named = {(name, index): bit for bit, (name, index) in where.items()}

    flop_of = {}
    for name, cell in pair["cells"].items():
        if cell["type"] in FLOPS:
            for index, bit in enumerate(cell["connections"]["Q"]):
                if isinstance(bit, int):
                    flop_of[bit] = (name, index)

    # A gold register bit without a start value shares one with the same bit
    # of the gate, where that has none either.
    shared = []
    for bit in flop_of:
        if init.get(bit, "x") != "x":
            continue
        name, offset = where[bit]
        if not name.startswith("gold."):
            continue
        twin = named.get(("gate." + name[len("gold."):], offset))
        if twin in flop_of and init.get(twin, "x") == "x":
            shared.append((bit, twin))

    # Each shared bit is read through a multiplexer that gives the common
    # start value in the first clock, and its flop starts at zero.
    next_bit = 1 + max(list(flop_of) + list(where) + [1])
    start = list(range(next_bit, next_bit + len(shared)))
    next_bit += len(shared)
    first = next_bit
    next_bit += 1
    raw = {}
    for pair_bits in shared:
        for bit in pair_bits:
            raw[bit] = next_bit
            next_bit += 1
    for cell in pair["cells"].values():
        if cell["type"] in FLOPS:
            cell["connections"]["Q"] = [raw.get(bit, bit) for bit in cell["connections"]["Q"]]
    for number, pair_bits in enumerate(shared):
        for side, bit in zip(("gold", "gate"), pair_bits):
            pair["cells"]["$share$%s$%d" % (side, number)] = {
                "hide_name": 1, "type": "$mux", "attributes": {},
                "parameters": {"WIDTH": binary(1, 32)},
                "port_directions": {"A": "input", "B": "input", "S": "input", "Y": "output"},
                "connections": {"A": [raw[bit]], "B": [start[number]], "S": [first], "Y": [bit]}}
    if shared:
        pair["cells"]["$share$first"] = {
            "hide_name": 1, "type": "$initstate", "attributes": {}, "parameters": {},
            "port_directions": {"Y": "output"}, "connections": {"Y": [first]}}
        pair["cells"]["$share$start"] = {
            "hide_name": 1, "type": "$anyseq", "attributes": {},
            "parameters": {"WIDTH": binary(len(shared), 32)},
            "port_directions": {"Y": "output"}, "connections": {"Y": start}}
        for side, column in (("gold", 0), ("gate", 1)):
            bits = [raw[pair_bits[column]] for pair_bits in shared]
            pair["netnames"]["share_%s_flop" % side] = {
                "hide_name": 0, "bits": bits, "attributes": {"init": "0" * len(bits)}}
        pair["netnames"]["share_start"] = {"hide_name": 0, "bits": start, "attributes": {}}
    (work / "pair_start.json").write_text(json.dumps(design))
    return len(shared), sum(1 for bit in flop_of if init.get(bit, "x") == "x") - 2 * len(shared)


def main():
    parser = argparse.ArgumentParser(description="Prove a mutant equivalent to the design.")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--id", required=True, help="row of the table")
    parser.add_argument("--out", default="build/mutants/equivalent", help="work folder")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for the proof")
    parser.add_argument("--engine", default=ENGINE, help="engine line of the proof")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    _, rows = read_table(root / args.table)
    row = next((row for row in rows if row["id"] == args.id), None)
    if row is None:
        sys.exit("prove: no row %s" % args.id)

    work = (root / args.out / row["id"]).resolve()
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    source = (root / row["file"]).resolve()
    lines = source.read_text().split("\n")
    index = locate(lines, row)
    if index is None:
        sys.exit("prove: the line of %s is gone" % row["id"])
    module = re.search(r"^\s*module\s+(\w+)", "\n".join(lines), re.M).group(1)
    lines[index] = row["new"]
    gate_text = re.sub(r"^(\s*module\s+)%s\b" % module, r"\g<1>%s_gate" % module,
                       "\n".join(lines), count=1, flags=re.M)
    (work / "gate.v").write_text(gate_text)

    files, includes = filelist(root)
    port_list, files = elaborate(files, includes, module, work)
    names = {name for _, name, _ in port_list}
    for needed in ("clk", "rst_n"):
        if needed not in names:
            sys.exit("prove: %s has no %s port" % (module, needed))
    pair, top = miter(module, port_list)
    (work / "mutant_pair.sv").write_text(pair)
    (work / "mutant_miter.sv").write_text(top)
    shared, loose = start_state(files, includes, work)
    print("prove: %d register bits of each copy start shared, %d start apart" % (shared, loose))

    # Undefined constants become free values in every clock, which only
    # widens the claim.
    (work / "miter.sby").write_text("""[options]
mode prove

[engines]
%s

[script]
read_json pair_start.json
read_verilog -sv -formal mutant_miter.sv
prep -top mutant_miter
flatten
setundef -anyseq

[files]
pair_start.json
mutant_miter.sv
""" % args.engine)

    print("prove: %s, %s line %d, module %s" % (row["id"], row["file"], index + 1, module))
    with (work / "sby.log").open("w") as handle:
        process = subprocess.Popen(["sby", "-f", "miter.sby"], cwd=work, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            kill_tree(process.pid)
            process.wait()
            sys.exit("prove: %s ran out of time (%d s)" % (row["id"], args.timeout))
    verdict = {0: "equivalent", 2: "not equivalent, a trace is in %s/miter" % work}
    print("prove: %s %s" % (row["id"], verdict.get(status, "gave no answer (sby exit %d)" % status)))
    sys.exit(0 if status == 0 else 1)


if __name__ == "__main__":
    main()
