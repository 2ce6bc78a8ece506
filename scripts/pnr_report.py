#!/usr/bin/env python3

import argparse
import json
import math
import re
import sys
from pathlib import Path

# Slack in the reports is rounded to 0.01 ps
TOLERANCE_PS = 0.011


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def read_metrics(path, keys):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    for key in keys:
        value = metrics[key]
        if isinstance(value, bool) or not isinstance(value, (int, float)) or not math.isfinite(value):
            raise ReportError(f"{path}: {key} is {value!r}, not a number")
    return metrics


# FINAL TIMING REPORT
# Sections start with a line of '=', a title line and a line of '-'.
def report_sections(text, path):
    sections = {}
    lines = text.splitlines()
    for index, line in enumerate(lines[:-2]):
        if line.startswith("=====") and lines[index + 2].startswith("-----"):
            title = lines[index + 1].strip()
            body = []
            for next_line in lines[index + 3:]:
                if next_line.startswith("====="):
                    break
                body.append(next_line)
            sections[title] = body
    if not sections:
        raise ReportError(f"{path}: no sections")
    return sections


# One path per path group: its group, the corner where there are several, and its slack
def worst_paths(body, title, path):
    paths = {}
    group = None
    corner = None
    for line in body:
        match = re.match(r"\s*Path Group:\s*(\S.*?)\s*$", line)
        if match:
            group = match.group(1)
            corner = None
            continue
        match = re.match(r"\s*Corner:\s*(\S+)\s*$", line)
        if match:
            corner = match.group(1)
            continue
        match = re.match(r"\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$", line)
        if match:
            if group is None:
                raise ReportError(f"{path}: slack without a path group in '{title}'")
            paths[group] = (float(match.group(1)), corner)
            group = None
    if not paths and not any("No paths found" in line for line in body):
        raise ReportError(f"{path}: no path in '{title}'")
    return paths


# PER-CORNER REPORT
# The stock reports give each path group's worst path over all corners only,
# so scripts/pnr_timing.tcl writes this one at the end of the flow
# (POST_FINAL_REPORT_TCL). A slack line covers every path that its clock
# launches or captures, and the group lines below it split that by path group.
def corner_timing(text, path):
    slack = {}
    groups = {}
    reset = {}
    nets = None
    for line in text.splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"slack (\S+) (\S+) (setup|hold) (-?\d+\.\d+|none)", line.strip())
        if match:
            corner, clock, check, value = match.groups()
            if (corner, clock, check) in slack:
                raise ReportError(f"{path}: second slack line for {corner} {clock} {check}")
            slack[(corner, clock, check)] = None if value == "none" else float(value)
            continue
        match = re.fullmatch(r"group (\S+) (\S+) (setup|hold) (-?\d+\.\d+) (\S.*)", line.strip())
        if match:
            corner, clock, check, value, group = match.groups()
            if (corner, clock, check, group) in groups:
                raise ReportError(f"{path}: second group line for {corner} {clock} {check} {group}")
            groups[(corner, clock, check, group)] = float(value)
            continue
        match = re.fullmatch(r"reset (\S+) (setup|hold) (-?\d+\.\d+|none)", line.strip())
        if match:
            corner, check, value = match.groups()
            if (corner, check) in reset:
                raise ReportError(f"{path}: second reset line for {corner} {check}")
            reset[(corner, check)] = None if value == "none" else float(value)
            continue
        match = re.fullmatch(r"nets routed (\d+) unrouted (\d+)", line.strip())
        if match:
            if nets is not None:
                raise ReportError(f"{path}: second nets line")
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        raise ReportError(f"{path}: unparsed line '{line}'")
    if not slack or not reset or nets is None:
        raise ReportError(f"{path}: no slack, reset or net lines")

    # Each slack line must be the worst of its group lines
    for key, value in slack.items():
        split = [group_value for (*group_key, _), group_value in groups.items()
                 if tuple(group_key) == key]
        worst = min(split, default=None)
        if (value is None) != (worst is None) or (
                value is not None and abs(value - worst) > TOLERANCE_PS):
            raise ReportError(f"{path}: {' '.join(key)} slack is {value}, its group lines "
                              f"give {worst}")
    for key in groups:
        if key[:3] not in slack:
            raise ReportError(f"{path}: group line without a slack line for {' '.join(key[:3])}")
    return slack, groups, reset, nets


# ROUTER DRC REPORT
# Each violation is a type line, a source line and a box line
def drc_count(text, path):
    count = 0
    expected = "violation type:"
    for line in text.splitlines():
        stripped = line.strip()
        if not stripped:
            continue
        if not stripped.startswith(expected):
            raise ReportError(f"{path}: unparsed line '{line}'")
        if expected == "violation type:":
            count += 1
        expected = {"violation type:": "srcs:", "srcs:": "bbox =", "bbox =": "violation type:"}[expected]
    if expected != "violation type:":
        raise ReportError(f"{path}: violation {count} is cut short")
    return count


def summarize(work_home, platform, nickname, variant, required_corners, required_clock):
    reports = work_home / "reports" / platform / nickname / variant
    logs = work_home / "logs" / platform / nickname / variant
    failures = []

    finish = read_metrics(logs / "6_report.json", [
        "finish__design__instance__area", "finish__design__instance__utilization",
        "finish__design__core__area", "finish__timing__setup__ws", "finish__timing__hold__ws"])
    route = read_metrics(logs / "5_2_route.json",
                         ["detailedroute__route__net", "detailedroute__route__drc_errors"])

    finish_path = reports / "6_finish.rpt"
    sections = report_sections(read_text(finish_path), finish_path)
    worst = {}
    for check, delay in (("setup", "max"), ("hold", "min")):
        title = f"finish report_checks -path_delay {delay}"
        if title not in sections:
            raise ReportError(f"{finish_path}: no section '{title}'")
        worst[check] = worst_paths(sections[title], title, finish_path)

    corner_path = reports / "6_corner_timing.rpt"
    slack, groups, reset, (routed, unrouted) = corner_timing(read_text(corner_path), corner_path)
    drc_path = reports / "5_route_drc.rpt"
    drc = drc_count(read_text(drc_path), drc_path)

    corners = sorted({key[0] for key in slack}, key=lambda name: (name != "WC", name))
    clocks = sorted({key[1] for key in slack})
    missing = [corner for corner in required_corners if corner not in corners]
    if missing:
        raise ReportError(f"{corner_path}: no lines for corner {', '.join(missing)}")

    # The core clock must have timed paths at every corner
    for corner in required_corners:
        for check in ("setup", "hold"):
            if slack.get((corner, required_clock, check)) is None:
                failures.append(f"{required_clock} {check} not timed at {corner}")

    print(f"== {variant}")
    print(f"cell area {finish['finish__design__instance__area']:.1f} um^2 in a core of "
          f"{finish['finish__design__core__area']:.1f} um^2, utilization "
          f"{100 * finish['finish__design__instance__utilization']:.1f} %")
    print(f"{'clock':<12} {'corner':<8} {'setup ps':>10} {'hold ps':>10}")
    for clock in clocks:
        for corner in corners:
            values = []
            for check in ("setup", "hold"):
                if (corner, clock, check) not in slack:
                    raise ReportError(f"{corner_path}: no {check} line for {corner} {clock}")
                value = slack[(corner, clock, check)]
                values.append("none" if value is None else f"{value:.2f}")
                if value is not None and value < 0:
                    failures.append(f"{check} slack {value:.2f} ps at {corner} on {clock}")
            print(f"{clock:<12} {corner:<8} {values[0]:>10} {values[1]:>10}")

    # The reset release must be timed at every corner
    for corner in corners:
        values = []
        for check in ("setup", "hold"):
            value = reset.get((corner, check))
            if value is None:
                failures.append(f"reset release {check} not timed at {corner}")
                values.append("none")
                continue
            values.append(f"{value:.2f}")
            if value < 0:
                failures.append(f"reset release {check} slack {value:.2f} ps at {corner}")
        print(f"{'reset':<12} {corner:<8} {values[0]:>10} {values[1]:>10}")

    # The worst path of each path group in the final report must be the worst
    # of its group lines over every corner and clock, and the reverse
    for check in ("setup", "hold"):
        timed = {}
        for (_, _, group_check, group), value in groups.items():
            if group_check == check:
                timed[group] = min(value, timed.get(group, value))
        for group, (value, corner) in worst[check].items():
            if group not in clocks:
                print(f"path group {group}: worst {check} slack {value:.2f} ps"
                      + (f" at {corner}" if corner else ""))
            if group not in timed or abs(timed[group] - value) > TOLERANCE_PS:
                raise ReportError(f"{finish_path}: worst {check} slack of path group {group} is "
                                  f"{value:.2f} ps, {corner_path} gives "
                                  f"{timed.get(group, 'none')}")
        unreported = sorted(timed.keys() - worst[check].keys())
        if unreported:
            raise ReportError(f"{corner_path}: {check} paths in path group "
                              f"{', '.join(unreported)}, which {finish_path} does not report")
    for check in ("setup", "hold"):
        value = finish[f"finish__timing__{check}__ws"]
        if value < 0:
            failures.append(f"worst {check} slack {value:.2f} ps in 6_report.json")

    # Nets of one pin are not counted, so the router's count can be higher
    if routed == 0 or routed + unrouted > route["detailedroute__route__net"]:
        raise ReportError(f"{corner_path} counts {routed + unrouted} signal nets, 5_2_route.json "
                          f"{route['detailedroute__route__net']}")
    if drc != route["detailedroute__route__drc_errors"]:
        raise ReportError(f"{drc_path} lists {drc} violations, 5_2_route.json "
                          f"{route['detailedroute__route__drc_errors']}")
    print(f"DRC violations {drc}")
    print(f"nets {route['detailedroute__route__net']}, signal nets routed {routed}, "
          f"unrouted {unrouted}")
    if drc:
        failures.append(f"{drc} DRC violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    return failures


def main():
    parser = argparse.ArgumentParser(
        description="Summarize and check the layout reports of OpenROAD flow runs.")
    parser.add_argument("work_home", type=Path)
    parser.add_argument("variants", nargs="+")
    parser.add_argument("--nickname", default="cmb_pnr")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--clock", default="i_clk")
    arguments = parser.parse_args()

    status = 0
    for variant in arguments.variants:
        try:
            failures = summarize(arguments.work_home, arguments.platform, arguments.nickname,
                                 variant, arguments.corners, arguments.clock)
        except ReportError as error:
            print(f"FAIL {variant}: {error}")
            status = 1
            continue
        for failure in failures:
            print(f"FAIL {variant}: {failure}")
        if failures:
            status = 1
        else:
            print(f"PASS {variant}")
    return status


if __name__ == "__main__":
    sys.exit(main())
