#!/usr/bin/env python3

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from draw_mutants import locate, read_table  # noqa: E402

# The miter holds the module of the mutated file twice, the original (gold)
# and the mutant (gate), on the same inputs. Every register starts at any
# value, the reset is held in the first clock, and from the second clock on
# every output must agree. abc pdr proves that for all clocks, so a mutant
# that passes can never be told apart at the module's ports.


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


def ports(files, includes, module, work):
    """(direction, name, width) of each port, from the elaborated module."""
    script = "read_verilog -sv %s %s; hierarchy -top %s; proc; write_json %s" % (
        " ".join("-I%s" % folder for folder in includes), " ".join(str(f) for f in files),
        module, work / "ports.json")
    result = subprocess.run(["yosys", "-q", "-p", script], cwd=work,
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("prove: the module did not elaborate\n" + result.stderr[-2000:])
    design = json.loads((work / "ports.json").read_text())
    found = design["modules"][module]["ports"]
    return [(port["direction"], name, len(port["bits"])) for name, port in found.items()]


def miter(module, port_list):
    decl, gold, gate, outputs = [], [], [], []
    for direction, name, width in port_list:
        vector = "[%d:0] " % (width - 1) if width > 1 else ""
        if direction == "input":
            decl.append("    input wire %s%s" % (vector, name))
            gold.append("      .%s(%s)" % (name, name))
            gate.append("      .%s(%s)" % (name, name))
        else:
            decl.append("    output wire %sgold_%s" % (vector, name))
            decl.append("    output wire %sgate_%s" % (vector, name))
            gold.append("      .%s(gold_%s)" % (name, name))
            gate.append("      .%s(gate_%s)" % (name, name))
            outputs.append("(gold_%s == gate_%s)" % (name, name))
    names = {name for _, name, _ in port_list}
    reset = "    if (!started) assume (!rst_n);\n" if "rst_n" in names else ""
    return """module mutant_miter (
%s
);

  %s gold (
%s
  );

  %s_gate gate (
%s
  );

  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
%s    if (started) assert (%s);
  end

endmodule
""" % (",\n".join(decl), module, ",\n".join(gold), module, ",\n".join(gate), reset,
       " && ".join(outputs))


def main():
    parser = argparse.ArgumentParser(description="Prove a mutant equivalent to the design.")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--id", required=True, help="row of the table")
    parser.add_argument("--out", default="build/mutants/equivalent", help="work folder")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for the proof")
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
    port_list = ports(files, includes, module, work)
    if not any(name == "clk" for _, name, _ in port_list):
        sys.exit("prove: %s has no clk port" % module)
    (work / "mutant_miter.sv").write_text(miter(module, port_list))

    # Sources are copied into the proof folder under their own names.
    entries = ["%s %s" % (path.name, path) for path in files]
    entries += ["%s %s" % (folder.name, folder) for folder in includes]
    entries += ["gate.v gate.v", "mutant_miter.sv mutant_miter.sv"]
    (work / "miter.sby").write_text("""[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -formal %s %s gate.v mutant_miter.sv
prep -top mutant_miter

[files]
%s
""" % (" ".join("-I%s" % folder.name for folder in includes),
       " ".join(path.name for path in files), "\n".join(entries)))

    print("prove: %s, %s line %d, module %s" % (row["id"], row["file"], index + 1, module))
    with (work / "sby.log").open("w") as handle:
        process = subprocess.Popen(["sby", "-f", "miter.sby"], cwd=work, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            sys.exit("prove: %s ran out of time (%d s)" % (row["id"], args.timeout))
    verdict = {0: "equivalent", 2: "not equivalent, a trace is in %s/miter" % work}
    print("prove: %s %s" % (row["id"], verdict.get(status, "gave no answer (sby exit %d)" % status)))
    sys.exit(0 if status == 0 else 1)


if __name__ == "__main__":
    main()
