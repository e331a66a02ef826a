#!/usr/bin/env python3
"""Find the unit runs of make synth: every kept unit once per parameter set, and its instances."""

import argparse
import json
import pathlib
import re
import subprocess
import sys

LIB_CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", re.M)


class PlanError(Exception):
    pass


def split_top_level(text):
    """Items of a comma-separated list, ignoring commas inside brackets."""
    items, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == "," and depth == 0:
            items.append(text[start:index])
            start = index + 1
    items.append(text[start:])
    return [item.strip() for item in items if item.strip()]


def header_parameters(module, files):
    """Names of the parameters a module declares in its header, which -G can set."""
    pattern = re.compile(
        rf"^\s*module\s+{re.escape(module)}\b\s*(?:import\s+[^;]*;\s*)*(#\s*\(|\()?", re.M)
    for path in files:
        text = re.sub(r"//[^\n]*", "", pathlib.Path(path).read_text(errors="replace"))
        match = pattern.search(text)
        if not match:
            continue
        if not match.group(1):
            raise PlanError(f"cannot read the header of {module} in {path}")
        if match.group(1) == "(":
            return []
        depth, index = 1, match.end()
        while depth:
            if index >= len(text):
                raise PlanError(f"unterminated parameter list of {module} in {path}")
            depth += {"(": 1, ")": -1}.get(text[index], 0)
            index += 1
        names, kind = [], None
        for item in split_top_level(text[match.end():index - 1]):
            words = item.split()
            if words[0] in ("parameter", "localparam"):
                kind = words[0]
            if kind is None or "=" not in item:
                raise PlanError(f"cannot read parameter '{item}' of {module} in {path}")
            name = re.search(r"(\w+)\s*(\[[^\]]*\]\s*)*=", item)
            if kind == "parameter":
                names.append(name.group(1))
        return names
    raise PlanError(f"no source file declares module {module}")


def bits(value, what):
    if not isinstance(value, str) or not re.fullmatch(r"[01]+", value):
        raise PlanError(f"{what} is not a plain integer ({value!r})")
    return int(value, 2)


class Planner:
    def __init__(self, args):
        self.args = args
        self.units = args.units.split()
        self.files = args.files.split()
        self.macros = []
        for lib in args.libs.split():
            self.macros += LIB_CELL.findall(pathlib.Path(lib).read_text(errors="replace"))
        self.headers = {}
        self.work = pathlib.Path(args.out) / "plan"
        self.work.mkdir(parents=True, exist_ok=True)

    def elaborate(self, module, params, extra_files=(), tag=None):
        """The design below one module with every other unit as a black box, read back as JSON."""
        tag = tag or module + "".join(f"_{name}{value}" for name, value in params)
        dump = self.work / f"{tag}.json"
        log = self.work / f"{tag}.log"
        blackboxes = [name for name in self.units + self.macros if name != module]
        slang = ["read_slang", "-D", "SYNTHESIS", "--keep-hierarchy", "--compat=vcs",
                 "--ignore-assertions", "--top", module, *self.args.defines.split()]
        slang += [f"-G {name}={value}" for name, value in params]
        slang += [f"--blackboxed-module {name}" for name in blackboxes]
        slang += self.files + [str(path) for path in extra_files]
        script = f"read_liberty -lib {self.args.libs}; {' '.join(slang)}; write_json {dump}"
        with open(log, "w") as handle:
            result = subprocess.run([self.args.yosys, "-m", "slang", "-p", script],
                                    stdout=handle, stderr=subprocess.STDOUT)
        if result.returncode != 0:
            raise PlanError(f"elaboration of {tag} failed, see {log}")
        return json.loads(dump.read_text())["modules"]

    def defaults(self, module):
        """Declared values of a unit's header parameters, read from an instance that sets none."""
        wrapper = self.work / f"{module}_defaults.sv"
        wrapper.write_text(f"module dlp_plan_defaults;\n  {module} u_unit ();\nendmodule\n")
        modules = self.elaborate("dlp_plan_defaults", (), [wrapper], f"{module}_defaults")
        cell = modules.get("dlp_plan_defaults", {}).get("cells", {}).get("u_unit")
        if cell is None:
            raise PlanError(f"elaboration of the defaults of {module} has no instance of it")
        raw = cell.get("parameters", {})
        values = {}
        for parameter in self.header(module):
            if parameter not in raw:
                raise PlanError(f"the defaults of {module} carry no value for {parameter}")
            values[parameter] = bits(raw[parameter], f"default of {module} {parameter}")
        return values

    def header(self, module):
        if module not in self.headers:
            self.headers[module] = header_parameters(module, self.files)
        return self.headers[module]

    def visit(self, module, params):
        """Instances of units directly below one run, its port widths and a size estimate."""
        modules = self.elaborate(module, params)
        if module not in modules:
            raise PlanError(f"elaboration of {module} has no module {module}")
        ports = {name: len(port["bits"]) for name, port in modules[module]["ports"].items()}
        size = 0
        children = {}
        declared = {}
        for name, body in modules.items():
            if body.get("attributes", {}).get("blackbox"):
                declared[name] = {port: len(info["bits"]) for port, info in body["ports"].items()}
                continue
            size += sum(len(net["bits"]) for net in body.get("netnames", {}).values())
            if name == module:
                path = ""
            else:
                _, _, path = name.partition("$")
                if not path.startswith(module + "."):
                    raise PlanError(f"module {name} has no instance path below {module}")
                path = path[len(module) + 1:] + "."
            for cell, info in body["cells"].items():
                if info["type"] not in self.units:
                    continue
                raw = info.get("parameters", {})
                header = []
                for parameter in self.header(info["type"]):
                    if parameter not in raw:
                        raise PlanError(f"{path}{cell} carries no value for {parameter}")
                    header.append((parameter, bits(raw[parameter], f"{path}{cell} {parameter}")))
                children[path + cell] = {"module": info["type"], "header": tuple(header),
                                         "parameters": raw}
        return ports, size, children, declared

    def run(self):
        top_params = self.args.top_params.split()
        root = (self.args.top, tuple(zip(top_params[::2], map(int, top_params[1::2]))))
        runs = {}
        queue = [root]
        while queue:
            key = queue.pop(0)
            if key in runs:
                continue
            ports, size, children, declared = self.visit(*key)
            runs[key] = {"ports": ports, "size": size, "children": children,
                         "declared": declared}
            queue += [(child["module"], child["header"]) for child in children.values()]

        # the front end declares a black box once per run, with the ports of one instance
        for key, run in runs.items():
            for path, child in run["children"].items():
                child_ports = runs[(child["module"], child["header"])]["ports"]
                if run["declared"].get(child["module"]) != child_ports:
                    raise PlanError(f"ports of the black box {child['module']} in {key[0]} "
                                    f"differ from those of {path}")

        names = self.names(runs)
        counts = {key: 0 for key in runs}

        def walk(key):
            counts[key] += 1
            for child in runs[key]["children"].values():
                walk((child["module"], child["header"]))

        walk(root)

        plan = {"top": self.args.top, "runs": {}}
        for key, run in sorted(runs.items(), key=lambda item: -item[1]["size"]):
            plan["runs"][names[key]] = {
                "module": key[0],
                "params": dict(key[1]),
                "instances": counts[key],
                "size": run["size"],
                "blackboxes": sorted({child["module"] for child in run["children"].values()}),
                "children": {path: {"run": names[(child["module"], child["header"])],
                                    "parameters": child["parameters"]}
                             for path, child in sorted(run["children"].items())},
            }
        return plan

    def names(self, runs):
        """A run is named after its module, and where one module has several parameter sets,
        after those of its parameters that differ between the sets and from their defaults."""
        by_module = {}
        for module, header in runs:
            by_module.setdefault(module, []).append(header)
        names = {}
        for module, headers in by_module.items():
            if len(headers) == 1:
                names[(module, headers[0])] = module
                continue
            defaults = self.defaults(module)
            differ = [index for index in range(len(headers[0]))
                      if len({header[index][1] for header in headers}) > 1]
            for header in headers:
                suffix = "".join(f"_{header[index][0]}{header[index][1]}" for index in differ
                                 if header[index][1] != defaults[header[index][0]])
                names[(module, header)] = module + suffix
            given = [names[(module, header)] for header in headers]
            if len(set(given)) != len(given):
                raise PlanError(f"the runs of {module} share a name: {' '.join(sorted(given))}")
        return names


def write_make(plan, path):
    lines = [f"STITCH_TOP := {plan['top']}",
             f"STITCH_RUNS := {' '.join(plan['runs'])}"]
    for name, run in plan["runs"].items():
        params = " ".join(f"{key} {value}" for key, value in run["params"].items())
        lines += [f"{name}_MODULE := {run['module']}",
                  f"{name}_PARAMS := {params}",
                  f"{name}_BLACKBOXES := {' '.join(run['blackboxes'])}"]
    path.write_text("\n".join(lines) + "\n")


def read_flow(path):
    """Variables of the flow configuration as written by make print-NAME into FLOW_NAME lines."""
    flow = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"FLOW_(\w+) := ?(.*)", line)
        if match:
            flow[match.group(1)] = match.group(2).strip()
    return flow


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow", required=True, type=pathlib.Path,
                        help="flow variables, FLOW_NAME := value on each line")
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    flow = read_flow(options.flow)
    needed = ["DESIGN_NAME", "VERILOG_TOP_PARAMS", "DLP_KEEP_UNITS", "VERILOG_FILES",
              "VERILOG_DEFINES", "ADDITIONAL_LIBS", "YOSYS_EXE"]
    missing = [name for name in needed if name not in flow]
    if missing:
        print(f"synth plan: {options.flow} gives no {missing[0]}", file=sys.stderr)
        return 1
    args = argparse.Namespace(top=flow["DESIGN_NAME"], top_params=flow["VERILOG_TOP_PARAMS"],
                              units=flow["DLP_KEEP_UNITS"], files=flow["VERILOG_FILES"],
                              defines=flow["VERILOG_DEFINES"], libs=flow["ADDITIONAL_LIBS"],
                              yosys=flow["YOSYS_EXE"], out=options.out)

    try:
        plan = Planner(args).run()
    except (PlanError, OSError, json.JSONDecodeError) as error:
        print(f"synth plan: {error}", file=sys.stderr)
        return 1
    out = pathlib.Path(args.out)
    (out / "plan.json").write_text(json.dumps(plan, indent=1) + "\n")
    write_make(plan, out / "plan.mk")
    for name, run in plan["runs"].items():
        params = " ".join(f"{key} {value}" for key, value in run["params"].items())
        print(f"  {name:<24} {run['module']:<14} {run['instances']:>4} x  {params}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
