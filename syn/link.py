#!/usr/bin/env python3
"""Link the netlist of dlp_top with the unit netlists of make synth into one Verilog file."""

import argparse
import json
import pathlib
import re
import sys

MODULE = re.compile(r"^module (\S+)\(([^;]*)\);", re.M)
PARAMETER = re.compile(r"\.(\w+)\((?:(\d+)'s?b([01]+)|\"([^\"]*)\")\)")
CONNECTION = re.compile(r"^\s*\.(\w+)\(", re.M)
RESIZED = re.compile(r"Resizing cell port .*")


class LinkError(Exception):
    pass


def value(raw):
    """A parameter value of the plan or the netlist as a number, or as text when it is a string."""
    return int(raw, 2) if re.fullmatch(r"[01]+", raw) else raw


def run_paths(build, name, module):
    base = build / name
    return {
        "netlist": base / "results" / "asap7" / module / "base" / "1_2_yosys.v",
        "stat": base / "reports" / "asap7" / module / "base" / "synth_stat.txt",
        "memories": base / "results" / "asap7" / module / "base" / "mem.json",
        "time": base / "synth_time.txt",
        "logs": base / "logs" / "asap7" / module / "base",
    }


def link_run(name, run, runs, paths):
    """The netlist of one run, renamed after the run, its black boxes pointed at their runs."""
    if not paths["netlist"].exists():
        raise LinkError(f"missing netlist {paths['netlist']}")
    for log in sorted(paths["logs"].glob("1_*.log")):
        resized = RESIZED.search(log.read_text(errors="replace"))
        if resized:
            raise LinkError(f"{log}: {resized.group(0)}")
    text = paths["netlist"].read_text(errors="replace")

    modules = MODULE.findall(text)
    if [module for module, _ in modules] != [run["module"]]:
        raise LinkError(f"{paths['netlist']} holds modules {[m for m, _ in modules]}, "
                        f"expected {run['module']} alone")

    expected = run["children"]
    found = set()
    if expected:
        types = "|".join(sorted({runs[child["run"]]["module"] for child in expected.values()},
                                key=len, reverse=True))
        instance = re.compile(rf"^  ({types})(?: #\((.*?)\n  \))? (\\\S+ |\w+) \(", re.M | re.S)
        pieces = []
        last = 0
        for match in instance.finditer(text):
            path = match.group(3).strip().lstrip("\\")
            if path not in expected:
                raise LinkError(f"{name}: black box {path} of {match.group(1)} is not planned")
            if path in found:
                raise LinkError(f"{name}: black box {path} appears twice")
            found.add(path)
            child = expected[path]
            target = runs[child["run"]]
            if match.group(1) != target["module"]:
                raise LinkError(f"{name}: {path} is a {match.group(1)}, planned {target['module']}")
            netlist_params = {}
            for parameter in PARAMETER.finditer(match.group(2) or ""):
                key, _, digits, string = parameter.groups()
                netlist_params[key] = int(digits, 2) if digits is not None else string
            planned = {key: value(raw) for key, raw in child["parameters"].items()}
            if netlist_params != planned:
                raise LinkError(f"{name}: parameters of {path} differ from the plan "
                                f"({netlist_params} against {planned})")
            body_end = text.find("\n  );", match.end())
            used = set(CONNECTION.findall(text, match.end(), body_end))
            unknown = used - set(target["ports"])
            if unknown:
                raise LinkError(f"{name}: {path} connects {sorted(unknown)}, which "
                                f"{child['run']} does not have")
            pieces += [text[last:match.start()], f"  {child['run']} {match.group(3)} ("]
            last = match.end()
        pieces.append(text[last:])
        text = "".join(pieces)
    missing = sorted(set(expected) - found)
    if missing:
        raise LinkError(f"{name}: {len(missing)} planned black boxes not found, first {missing[0]}")

    if name != run["module"]:
        text = re.sub(rf"^module {run['module']}\(", f"module {name}(", text, count=1, flags=re.M)
    return text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--plan", required=True, type=pathlib.Path)
    parser.add_argument("--build", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    args = parser.parse_args()

    try:
        plan = json.loads(args.plan.read_text())
        runs = plan["runs"]
        paths = {name: run_paths(args.build, name, run["module"]) for name, run in runs.items()}
        for name, run in runs.items():
            if not paths[name]["netlist"].exists():
                raise LinkError(f"missing netlist {paths[name]['netlist']}")
            header = MODULE.search(paths[name]["netlist"].read_text(errors="replace"))
            if not header:
                raise LinkError(f"no module in {paths[name]['netlist']}")
            run["ports"] = [port.strip() for port in header.group(2).split(",")]
        top = next(name for name, run in runs.items() if run["module"] == plan["top"])
        order = [top] + [name for name in runs if name != top]
        args.out.mkdir(parents=True, exist_ok=True)
        with open(args.out / f"{plan['top']}.v", "w") as linked:
            for name in order:
                linked.write(link_run(name, runs[name], runs, paths[name]))
    except (LinkError, OSError, KeyError, json.JSONDecodeError) as error:
        print(f"synth link: {error}", file=sys.stderr)
        return 1

    record = {"top": plan["top"], "runs": {}}
    for name in order:
        record["runs"][name] = {"module": runs[name]["module"],
                                "params": runs[name]["params"],
                                "instances": runs[name]["instances"],
                                "blackboxes": {},
                                **{key: str(path) for key, path in paths[name].items()}}
        for child in runs[name]["children"].values():
            module = runs[child["run"]]["module"]
            blackboxes = record["runs"][name]["blackboxes"]
            blackboxes[module] = blackboxes.get(module, 0) + 1
    (args.out / "link.json").write_text(json.dumps(record, indent=1) + "\n")
    print(f"linked {len(order)} netlists into {args.out / (plan['top'] + '.v')}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
