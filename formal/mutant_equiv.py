#!/usr/bin/env python3
"""Prove one row of the mutant table sequentially equivalent to the committed RTL."""

import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
from mutants import apply, read_table  # noqa: E402

ROWS = ROOT / "formal" / "mutants"
TOOLS = ["yosys", "sby", "yosys-smtbmc", "yices-smt2", "bitwuzla"]
DEPTH = 2
LIMIT = 1800

# rows whose module is not equivalent alone are compared in the parent that drives it, or in
# a harness of formal/mutants that joins the module to the only reader of an output, m157
# in one that holds both rings at their shipped table sizes, and m170 in one that shows the
# descriptor command only while it is valid
SCOPE = {
    "m45": "dlp_enc_intake",
    "m65": "dlp_enc_intake",
    "m70": "dlp_regs_jobq_fv",
    "m73": "dlp_rrec",
    "m103": "dlp_rrec_order_fv",
    "m141": "dlp_front",
    "m157": "dlp_jobq_rings_fv",
    "m170": "dlp_jobq_desc_fv",
}

# flops of the mutated copy that may differ from their twins, by path below the module
LOOSE = {
    "m45": [r"u_seg\.rem_q"],
    "m49": [r"held_final_q"],
    "m57": [r"copy_rd_buffer_q", r"copy_rd_col_q"],
    "m61": [r"slot_q"],
    "m64": [r"u_seg\.(count_q|window_q)",
            r"u_tb_crc\.(state_q|left_q|out_valid_q|out_data_q|spill_q)"],
    "m65": [r"u_tb_crc\.(crc_q|spill_q|out_data_q)", r"u_seg\.window_q"],
    "m70": [r"u_regs\.regs_jobq_abort_tag_o"],
    "m73": [r"g_prio\[\d\]\.u_fetch\.block_beat_q"],
    "m74": [r"s2_q", r"s3_q"],
    "m103": [r"g_prio\[\d\]\.u_order\.compare_q", r"g_prio\[\d\]\.u_order\.hold_q"],
    "m156": [r"task_job_q"],
    "m170": [r"u_jobq\.fetch_cmd_addr_q"],
}

# Yices had not closed the induction of m74 after 17 minutes, and Bitwuzla closes it in 3 to 7.
# Bitwuzla also closes m64 and m65 three to four times faster than Yices. Yices had not closed
# m157 on the 32-entry ring alone after 30 minutes, and Bitwuzla closes both rings in about 6.
ENGINE = {"m64": "smtbmc bitwuzla", "m65": "smtbmc bitwuzla", "m74": "smtbmc bitwuzla",
          "m157": "smtbmc bitwuzla"}


def run(command, log, cwd, deadline):
    limit = max(1, deadline - time.monotonic())
    with open(log, "w") as out:
        try:
            return subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=limit).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\ntime-out after {limit:.0f} s\n")
            return None


def sources():
    """The shipped build without the bound checkers: packages first, then modules."""
    names = (ROOT / "rtl" / "dlp_top.f").read_text().split()
    names = [name for name in names if not name.startswith("rtl/checkers/")]
    names += sorted(str(path.relative_to(ROOT)) for path in ROWS.glob("*_fv.sv"))
    packages = [name for name in names if name.endswith("_pkg.sv")]
    return packages, [name for name in names if name not in packages]


def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.M)
    if not match:
        sys.exit(f"mutant_equiv: no module in {path}")
    return match.group(1)


def copies(row, work):
    """The shipped build twice, as committed in gold and with the row applied in gate."""
    packages, modules = sources()
    if row["file"] not in modules:
        sys.exit(f"mutant_equiv: {row['file']} is not a module file of the shipped build")
    for side in ("gold", "gate"):
        for name in packages + modules:
            target = work / side / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copyfile(ROOT / name, target)
    if not apply(row, work / "gate"):
        sys.exit(f"mutant_equiv: the old text of {row['id']} is not in {row['file']}")
    return packages, modules


def prepare(row, work):
    """Both copies, every module of gate renamed with the suffix _mutant."""
    packages, modules = copies(row, work)
    declared = [module_of(work / "gate" / name) for name in modules]
    pattern = re.compile(r"\b(" + "|".join(map(re.escape, declared)) + r")\b")
    for name in modules:
        path = work / "gate" / name
        path.write_text(pattern.sub(r"\1_mutant", path.read_text()))
    files = [work / "gold" / name for name in packages + modules]
    files += [work / "gate" / name for name in modules]
    return files


def yosys(work, name, script, deadline):
    (work / f"{name}.ys").write_text(script)
    status = run(["yosys", "-q", "-l", f"{name}.log", "-s", f"{name}.ys"], work / f"{name}.out",
                 work, deadline)
    if status != 0:
        sys.exit(f"mutant_equiv: yosys {name} failed, see {work / name}.log")


def ports(work, top, files, deadline):
    read = " ".join(str(path) for path in files)
    yosys(work, "ports", f"read_slang --top {top} {read}\ntee -o ports.txt portlist {top}\n",
          deadline)
    found = re.findall(r"^(input|output) \[(\d+):0\] (\S+)$", (work / "ports.txt").read_text(),
                       re.M)
    if not found:
        sys.exit(f"mutant_equiv: no ports found for {top}")
    return [(direction, int(msb) + 1, name) for direction, msb, name in found]


def miter(row, top, port_list):
    lines = ["module dlp_mutant_miter ("]
    inputs = [(width, name) for direction, width, name in port_list
              if direction == "input" and name != "rst_ni"]
    lines += [f"    input logic [{width - 1}:0] {name}," for width, name in inputs]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]

    # reset in the first cycle only
    lines += ["  logic reset_q = 1'b1;", "  logic rst_ni;", "",
              "  always_ff @(posedge clk_i) begin", "    reset_q <= 1'b0;", "  end", "",
              "  assign rst_ni = !reset_q;", ""]
    outputs = [(width, name) for direction, width, name in port_list if direction == "output"]
    for width, name in outputs:
        lines += [f"  logic [{width - 1}:0] gold_{name};", f"  logic [{width - 1}:0] gate_{name};"]
    for side, module in (("gold", top), ("gate", f"{top}_mutant")):
        lines += ["", f"  {module} {side} ("]
        lines += [f"      .{name}({name})," for direction, _, name in port_list
                  if direction == "input"]
        lines += [f"      .{name}({side}_{name})," for _, name in outputs]
        lines[-1] = lines[-1].rstrip(",")
        lines += ["  );"]
    lines += ["", "  always_comb begin"]
    lines += [f"    assert (gold_{name} == gate_{name});" for _, name in outputs]
    lines += ["  end"]
    invariants = ROWS / f"{row['id']}.sv"
    if invariants.exists():
        lines += ["", f'  `include "{invariants}"']
    lines += ["", "endmodule", ""]
    return "\n".join(lines)


class Netlist:
    """Cells added to the miter in RTLIL."""

    def __init__(self):
        self.wires = []
        self.lines = []
        self.count = 0

    def name(self):
        self.count += 1
        return f"$mutant_{self.count}"

    def wire(self, width, value=None):
        wire = self.name()
        self.wires.append(f"  wire width {width} {wire}")
        if value is not None:
            self.lines.append(f"  connect {wire} {value}")
        return wire

    def cell(self, kind, ports, params=None, width=1):
        output = self.wire(width)
        self.lines.append(f"  cell ${kind} {self.name()}")
        self.lines += [f"    parameter \\{key} {value}" for key, value in (params or {}).items()]
        self.lines += [f"    connect \\{key} {value}" for key, value in ports.items()]
        self.lines += [f"    connect \\Y {output}", "  end"]
        return output

    def binary(self, kind, a, b, width, out=1):
        return self.cell(kind, {"A": a, "B": b}, {"A_SIGNED": 0, "B_SIGNED": 0,
                                                  "A_WIDTH": width, "B_WIDTH": width,
                                                  "Y_WIDTH": out}, out)

    def unary(self, kind, a, width):
        return self.cell(kind, {"A": a}, {"A_SIGNED": 0, "A_WIDTH": width, "Y_WIDTH": 1})

    def check(self, kind, condition, enable="1'1"):
        self.lines += [f"  cell ${kind} {self.name()}", f"    connect \\A {condition}",
                       f"    connect \\EN {enable}", "  end"]

    def equal_where(self, gold, gate, width, enable):
        """gold and gate agree unless the enable is low."""
        same = self.binary("eq", gold, gate, width)
        return self.binary("or", self.unary("logic_not", enable, 1), same, 1)


CELL = re.compile(r"^  cell \$(\w+) (\S+)\n(.*?)^  end\n", re.M | re.S)


def fields(body):
    params = dict(re.findall(r"^\s+parameter \\(\w+) (.*)$", body, re.M))
    ports = dict(re.findall(r"^\s+connect \\(\w+) (.*)$", body, re.M))
    return params, ports


def correspond(text, loose):
    """Asserts that every flop of the mutated copy equals its twin, except the loose ones,
    whose conditions the row's own file gives. The logic of the mutated copy reads the twin
    in place of each asserted flop, so that the shared logic merges and the proof is left with
    the cone of the fault. This is sound because the first cycle in which a flop and its twin
    differ fails its assertion before any logic has read the substitute. Flops without reset
    start equal. Each memory of the mutated copy becomes read ports of its twin, and its
    writes are asserted to be the twin's, so that both copies keep the same contents."""
    net = Netlist()
    init = net.cell("initstate", {})
    cells = {name: (kind, *fields(body), match.group(0))
             for match in CELL.finditer(text) for kind, name, body in [match.groups()]}
    flops = {ports["Q"]: (kind, params, block) for kind, params, ports, block in cells.values()
             if "dff" in kind and "Q" in ports}
    counts = {"asserted": 0, "loose": 0, "memories": 0}
    for q_sig, (kind, params, block) in flops.items():
        twin = q_sig.replace("\\gate.", "\\gold.")
        if not q_sig.startswith("\\gate.") or twin not in flops:
            continue
        width = int(params["WIDTH"])
        path = q_sig.split()[0][len("\\gate."):]
        output = q_sig
        if not any(re.fullmatch(pattern, path) for pattern in loose):
            output = net.wire(width)
            text = text.replace(block, block.replace(f"connect \\Q {q_sig}\n",
                                                     f"connect \\Q {output}\n"))
            net.lines.append(f"  connect {q_sig} {twin}")
        same = net.binary("eq", twin, output, width)
        # the design resets asynchronously, and a synchronous reset here is a data path mux
        if not kind.startswith(("adff", "aldff", "dffsr")):
            net.check("assume", same, init)
        if output == q_sig:
            counts["loose"] += 1
        else:
            net.check("assert", same)
            counts["asserted"] += 1
    for name, (kind, params, ports, block) in cells.items():
        twin_name = name.replace("\\gate.", "\\gold.", 1)
        twin = cells.get(twin_name)
        if kind != "mem_v2" or not name.startswith("\\gate.") or twin is None:
            continue
        # the row's own file may add read ports to the original's memory
        if shape_of(params) != shape_of(twin[1]) \
                or int(params["RD_PORTS"]) > int(twin[1]["RD_PORTS"]):
            sys.exit(f"mutant_equiv: memory {name} differs from its twin")
        _, twin_params, twin_ports, twin_block = twin
        abits, width = int(params["ABITS"]), int(params["WIDTH"])
        wr_ports, size = int(params["WR_PORTS"]), int(params["SIZE"])
        port = {key: (net.wire(wr_ports * bits, twin_ports[key]),
                      net.wire(wr_ports * bits, ports[key]))
                for key, bits in (("WR_EN", width), ("WR_ADDR", abits), ("WR_DATA", width))}
        for index in range(wr_ports):
            bits = f"[{(index + 1) * width - 1}:{index * width}]"
            addr_bits = f"[{(index + 1) * abits - 1}:{index * abits}]"
            # a write outside the memory changes nothing
            enable = []
            for side in range(2):
                addr = f"{port['WR_ADDR'][side]} {addr_bits}"
                inside = net.binary("lt", addr, f"{abits}'{size:0{abits}b}", abits) \
                    if size < 2 ** abits else "1'1"
                enable.append(net.binary("and", f"{port['WR_EN'][side]} {bits}",
                                         f"{{ {' '.join([inside] * width)} }}", width, width))
            net.check("assert", net.binary("eq", *enable, width))
            written = net.unary("reduce_or", enable[0], width)
            addr = [f"{wire} {addr_bits}" for wire in port["WR_ADDR"]]
            net.check("assert", net.equal_where(*addr, abits, written))
            data = [net.binary("and", f"{wire} {bits}", enable[0], width, width)
                    for wire in port["WR_DATA"]]
            net.check("assert", net.binary("eq", *data, width))
        # the twin takes the read ports of the mutated copy's memory as its own
        joined = dict(twin_params)
        for key, value in twin_params.items():
            if key.startswith("RD_") and key != "RD_PORTS":
                joined[key] = join_const(params[key], value)
        joined["RD_PORTS"] = str(int(twin_params["RD_PORTS"]) + int(params["RD_PORTS"]))
        lines = [f"  cell $mem_v2 {twin_name}"]
        lines += [f"    parameter \\{key} {value}" for key, value in joined.items()]
        for key, value in twin_ports.items():
            if key.startswith("RD_"):
                value = f"{{ {ports[key]} {value} }}"
            lines.append(f"    connect \\{key} {value}")
        text = text.replace(block, "").replace(twin_block, "\n".join(lines) + "\n  end\n")
        counts["memories"] += 1
    # wires go first, because RTLIL declares a wire before its use
    marker = "module \\dlp_mutant_miter\n"
    head, _, tail = text.partition(marker)
    body, _, rest = tail.partition("\nend\n")
    lines = net.wires + [body] + net.lines
    return head + marker + "\n".join(lines) + "\nend\n" + rest, counts


def shape_of(params):
    """The parameters of a memory apart from its name and read ports."""
    return {key: value for key, value in params.items()
            if key != "MEMID" and not key.startswith("RD_")}


def join_const(high, low):
    """Two RTLIL constants side by side, each written out to its full width."""
    def bits(value):
        width, _, digits = value.partition("'")
        fill = digits[0] if digits[:1] in ("x", "z") else "0"
        return digits.rjust(int(width), fill)
    joined = bits(high) + bits(low)
    return f"{len(joined)}'{joined}"


def start_row(name, description, tools):
    """The row named on the command line, its empty work folder, the deadline and the engine."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("id")
    parser.add_argument("--engine", help="sby engine line in place of the row's own")
    parser.add_argument("--depth", type=int, default=DEPTH, help="k-induction depth")
    parser.add_argument("--limit", type=int, default=LIMIT, help="time limit in seconds")
    args = parser.parse_args()

    missing = [tool for tool in tools if shutil.which(tool) is None]
    if missing:
        sys.exit(f"{name}: missing tool {', '.join(missing)}, no proof was run")
    rows = [row for row in read_table() if row["id"] == args.id]
    if not rows:
        sys.exit(f"{name}: {args.id} is not in the mutant table")
    row = rows[0]
    work = ROOT / os.environ.get("BUILD", "build") / name / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    start = time.monotonic()
    engine = args.engine or ENGINE.get(row["id"], "smtbmc yices")
    return args, row, work, start, start + args.limit, engine


def main():
    args, row, work, start, deadline, engine = start_row("mutant_equiv", __doc__, TOOLS)

    files = prepare(row, work)
    top = SCOPE.get(row["id"]) or module_of(ROOT / row["file"])
    gold_files = [path for path in files if "/gate/" not in str(path)]
    (work / "miter.sv").write_text(miter(row, top, ports(work, top, gold_files, deadline)))
    read = " ".join(str(path) for path in files + [work / "miter.sv"])
    # read registers stay flops, so that they pair with their twins like any other flop
    script = [f"read_slang --top dlp_mutant_miter {read}",
              "prep -flatten -nomem -top dlp_mutant_miter", "opt_clean", "opt_dff",
              "memory -nomap -nordff", "memory_map -rom-only", "setundef -zero", "opt_clean",
              "write_rtlil design.il"]
    yosys(work, "design", "\n".join(script) + "\n", deadline)
    text, counts = correspond((work / "design.il").read_text(), LOOSE.get(row["id"], []))
    (work / "miter.il").write_text(text)
    print(f"mutant_equiv: {row['id']} in {top}, {counts['asserted']} flops asserted equal to "
          f"their twins, {counts['loose']} loose, {counts['memories']} memories shared",
          flush=True)

    # sby stops its own engines at its time-out, which the wait below only backs up
    remaining = max(1, int(deadline - time.monotonic()))
    options = ["mode prove", f"depth {args.depth}", f"timeout {remaining}"]
    # flops on both clock edges need the solver to step edge by edge
    if "\\CLK_POLARITY 0" in text:
        options.append("multiclock on")
    sby = "\n".join(["[options]", *options, "", "[engines]", engine, "", "[script]",
                     "read_rtlil miter.il", "prep -top dlp_mutant_miter", "opt -full", "",
                     "[files]", str(work / "miter.il"), ""])
    (work / "equiv.sby").write_text(sby)
    status = run(["sby", "-f", "-d", "proof", "equiv.sby"], work / "sby.log", work,
                 deadline + 60)
    result = (work / "proof" / "status").read_text().split()[0] \
        if (work / "proof" / "status").exists() else "ERROR"
    if status is None:
        result = "TIMEOUT"
    elapsed = time.monotonic() - start
    print(f"mutant_equiv: {row['id']} {top} {engine} depth {args.depth} {result} "
          f"{elapsed:.0f} s")
    if result != "PASS":
        print(f"mutant_equiv:   see {work / 'sby.log'}")
    return 0 if result == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
