"""Readers of the flow's reports, shared by the synthesis and layout summaries."""

import json
import re

MACRO = re.compile(r"^fake(ram|regfile)")
NUMBER = r"[\d.]+(?:[Ee][-+]?\d+)?"
CELL_LINE = re.compile(rf"^\s*(\d+)\s+({NUMBER})\s+(\S+)\s*$")
SLACK_VALUE = re.compile(r"(-?\d+(?:\.\d+)?)\s*$")
ELAPSED = re.compile(r"^\s*Elapsed \(wall clock\) time \([^)]*\):\s*(\S+)\s*$", re.M)
RESIDENT = re.compile(r"^\s*Maximum resident set size \(kbytes\):\s*(\d+)\s*$", re.M)
EXIT_STATUS = re.compile(r"^\s*Exit status:\s*(\d+)\s*$", re.M)
ENDPOINT_LINE = re.compile(r"^(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
ENDPOINT_HEADER = re.compile(
    r"^((max_delay/setup|min_delay/hold) group \S+|Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def section(text, title):
    """Lines of one '=== title ===' section of a yosys stat report."""
    lines = text.splitlines()
    marker = f"=== {title} ==="
    try:
        start = next(i for i, line in enumerate(lines) if line.strip() == marker)
    except StopIteration:
        raise ReportError(f"stat report has no '{marker}' section") from None
    body = []
    for line in lines[start + 1:]:
        if line.strip().startswith("=== "):
            break
        body.append(line)
    return body


def read_slack(path):
    text = read_text(path).strip()
    match = SLACK_VALUE.search(text)
    if not match:
        raise ReportError(f"cannot read a value from {path}: {text[:80]!r}")
    return float(match.group(1))


def read_json(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} is not valid JSON: {error}") from None


def read_paths(path, allow_empty=False):
    """Slack, start, end and arrival in ps of every path of a report_checks JSON report."""
    checks = read_json(path).get("checks")
    if not isinstance(checks, list) or not (checks or allow_empty):
        raise ReportError(f"{path} holds no path")
    paths = []
    for check in checks:
        try:
            paths.append((float(check["slack"]) * 1e12, check["startpoint"], check["endpoint"],
                          float(check["data_arrival_time"]) * 1e12))
        except (KeyError, TypeError, ValueError):
            raise ReportError(f"unexpected path record in {path}: {str(check)[:120]}") from None
    return paths


def read_endpoints(path):
    """Endpoint, slack and whether it fails, from report_checks in its end format."""
    lines = [line.strip() for line in read_text(path).splitlines() if line.strip()]
    # report_checks writes only this line when no path is left after its filters
    if lines == ["No paths found."]:
        return []
    endpoints = []
    for line in lines:
        match = ENDPOINT_LINE.match(line)
        if match:
            endpoints.append((match.group(1), float(match.group(5)), match.group(6) == "VIOLATED"))
        elif not ENDPOINT_HEADER.match(line):
            raise ReportError(f"unparsed line in {path}: {line[:80]}")
    return endpoints


def read_run_time(path):
    """Wall-clock time, peak memory in KiB and exit status from the output of time -v."""
    text = read_text(path)
    elapsed = ELAPSED.search(text)
    resident = RESIDENT.search(text)
    status = EXIT_STATUS.search(text)
    if not elapsed or not resident or not status:
        raise ReportError(f"no elapsed time, peak memory or exit status in {path}")
    if "terminated by signal" in text:
        raise ReportError(f"{path}: the command was killed by a signal")
    return elapsed.group(1), int(resident.group(1)), int(status.group(1))
