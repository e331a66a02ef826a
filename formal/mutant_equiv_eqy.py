#!/usr/bin/env python3
"""Prove one row of the mutant table equivalent to the committed RTL with eqy."""

import re
import sys
import time

from mutant_equiv import LOOSE, ROOT, ROWS, SCOPE, copies, module_of, ports, run, start_row, yosys

TOOLS = ["yosys", "eqy", "sby", "yosys-smtbmc", "yices-smt2", "bitwuzla"]


def wrapper(row, top, port_list):
    lines = ["module dlp_mutant_top ("]
    lines += [f"    {direction} logic [{width - 1}:0] {name},"
              for direction, width, name in port_list if name != "rst_ni"]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]

    # reset in the first cycle only
    lines += ["  logic reset_q = 1'b1;", "", "  always_ff @(posedge clk_i) begin",
              "    reset_q <= 1'b0;", "  end", ""]
    extra = ROWS / f"{row['id']}_eqy.sv"
    if extra.exists():
        lines += [f'  `include "{extra}"', ""]
    lines += [f"  {top} u_dut ("]
    lines += [f"      .{name}({'!reset_q' if name == 'rst_ni' else name}),"
              for _, _, name in port_list]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  );", "", "endmodule", ""]
    return "\n".join(lines)


def flops(text):
    """Wires driven by a flop, memories included once they are mapped to flops."""
    names = set()
    for match in re.finditer(r"^  cell \$(\w+) \S+\n(.*?)^  end\n", text, re.M | re.S):
        kind, body = match.groups()
        if "ff" not in kind:
            continue
        q_sig = re.search(r"^\s+connect \\Q (.*)$", body, re.M)
        if q_sig:
            names.update(re.findall(r"\\(\S+)", q_sig.group(1)))
    return sorted(names)


def main():
    args, row, work, start, deadline, engine = start_row("mutant_equiv_eqy", __doc__, TOOLS)

    names = sum(copies(row, work), [])
    top = SCOPE.get(row["id"]) or module_of(ROOT / row["file"])
    port_list = ports(work, top, [work / "gold" / name for name in names], deadline)
    (work / "top.sv").write_text(wrapper(row, top, port_list))
    for side in ("gold", "gate"):
        read = " ".join(str(work / side / name) for name in names)
        script = [f"read_slang --top dlp_mutant_top {read} {work / 'top.sv'}",
                  "prep -flatten -nomem -top dlp_mutant_top", "opt_clean", "opt_dff",
                  "memory -nordff", "opt_clean", "setundef -zero -init", f"write_rtlil {side}.il"]
        yosys(work, side, "\n".join(script) + "\n", deadline)

    loose = LOOSE.get(row["id"], [])
    matched = [name for name in flops((work / "gold.il").read_text())
               if not any(re.fullmatch(r"u_dut\." + pattern, name) for pattern in loose)]
    matched += [name for _, _, name in port_list if name != "rst_ni"]
    extra = ROWS / f"{row['id']}_eqy.sv"
    if extra.exists():
        matched += re.findall(r"^\s*logic\b[^;]*?\b(dlp_mutant_\w+)", extra.read_text(), re.M)
    remaining = max(1, int(deadline - time.monotonic()))
    config = ["[gold]", f"read_rtlil {work / 'gold.il'}", "", "[gate]",
              f"read_rtlil {work / 'gate.il'}", "", "[match *]", "nodefault"]
    config += [f"gold-match {name}" for name in matched]
    # one partition, so that the matched flops of earlier cycles are the induction hypothesis
    config += ["", "[partition *]", "merge *", "", "[strategy sby]", "use sby",
               f"depth {args.depth}", f"engine {engine}", "xprop on", f"timeout {remaining}", ""]
    (work / "equiv.eqy").write_text("\n".join(config))
    status = run(["eqy", "-f", "-d", "eqy", "equiv.eqy"], work / "eqy.log", work, deadline + 60)
    text = (work / "eqy.log").read_text()
    result = "PASS" if status == 0 and "DONE (PASS" in text else "FAIL"
    if status is None or "': timeout" in text:
        result = "TIMEOUT"
    elapsed = time.monotonic() - start
    print(f"mutant_equiv_eqy: {row['id']} {top} eqy {engine} depth {args.depth} {result} "
          f"{elapsed:.0f} s, {len(matched)} nets matched")
    return 0 if result == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
