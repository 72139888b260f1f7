#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
CORNER_LINE = re.compile(r"^(WC|BC) (setup|hold|recovery|removal) (-?\d+(?:\.\d+)?(?:e-?\d+)?|none)$")
UNROUTED_LINE = re.compile(r"^unrouted nets (\d+)$")
VERDICT_LINE = re.compile(r"Verdict: ([A-Z-]+) \(exit (\d)\)")


class ReportError(Exception):
    pass


def read_metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    metrics = json.loads(path.read_text())
    missing = [key for key in keys if key not in metrics]
    if missing:
        raise ReportError(f"{path} has no {', '.join(missing)}")
    return [metrics[key] for key in keys]


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        corner = CORNER_LINE.match(line)
        routes = UNROUTED_LINE.match(line)
        if corner and corner[3] == "none":
            raise ReportError(f"{path}: no {corner[2]} path at {corner[1]}")
        elif corner:
            slack[corner[1], corner[2]] = float(corner[3])
        elif routes:
            unrouted = int(routes[1])
        else:
            raise ReportError(f"{path}: cannot read '{line}'")
    wanted = [(corner, check) for corner in CORNERS for check in CHECKS]
    missing = [" ".join(key) for key in wanted if key not in slack]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    if unrouted is None:
        raise ReportError(f"{path} lacks the unrouted count")
    return [slack[key] for key in wanted], unrouted


def read_equivalence(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    verdicts = VERDICT_LINE.findall(path.read_text())
    if not verdicts:
        raise ReportError(f"{path} gives no verdict")
    verdict, status = verdicts[-1]
    return "equivalent" if status == "0" else verdict.lower()


STAGES = (
    ("2_1_floorplan", "floorplan"),
    ("2_4_floorplan_pdn", "power grid"),
    ("3_3_place_gp", "global placement"),
    ("3_5_place_dp", "placement"),
    ("4_1_cts", "clock tree"),
    ("5_1_grt", "global route"),
    ("5_2_route", "detailed route"),
    ("6_report", "final report"),
)


def latest_metric(logs, suffix):
    for name, _ in reversed(STAGES):
        path = logs / f"{name}.json"
        if path.is_file():
            metrics = json.loads(path.read_text())
            for key, value in metrics.items():
                if key.endswith(suffix) and ":" not in key:
                    return value, name
    return None, None


def partial_row(unit, commit, logs, base, error):
    reached = [label for name, label in STAGES if (logs / f"{name}.json").is_file()]
    if not reached:
        raise error
    cells, _ = latest_metric(logs, "__design__instance__count__stdcell")
    area, _ = latest_metric(logs, "__design__instance__area")
    macros, _ = latest_metric(logs, "__design__instance__count__macros")
    setup, stage = latest_metric(logs, "__timing__setup__ws")
    hold, _ = latest_metric(logs, "__timing__hold__ws")
    drc = "-"
    if (logs / "5_2_route.json").is_file():
        (drc,) = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    slack = [f"{setup:.1f}*", f"{hold:.1f}*"] if stage else ["-", "-"]
    slack += ["-"] * (2 * len(CHECKS) - 2)
    equivalence = "-"
    if (base / "eq" / "eq.log").is_file():
        try:
            equivalence = read_equivalence(base / "eq" / "eq.log")
        except ReportError:
            equivalence = "no verdict"
    return [unit, commit, reached[-1], cells if cells is not None else "-",
            f"{area:.1f}" if area is not None else "-", macros if macros is not None else "-",
            *slack, "-", drc, equivalence, "fail"]


def unit_row(root, unit):
    base = root / unit
    logs = base / "logs" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"
    commit_file = base / "rtl_commit"
    commit = commit_file.read_text().strip() if commit_file.is_file() else "-"
    try:
        cells, area, macros = read_metrics(
            logs / "6_report.json",
            [
                "finish__design__instance__count__stdcell",
                "finish__design__instance__area",
                "finish__design__instance__count__macros",
            ],
        )
        (drc,) = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
        if not (reports / "5_route_drc.rpt").is_file():
            raise ReportError(f"missing {reports / '5_route_drc.rpt'}")
        slacks, unrouted = read_corners(reports / "6_corners.rpt")
        equivalence = read_equivalence(base / "eq" / "eq.log")
    except ReportError as error:
        return partial_row(unit, commit, logs, base, error), str(error)
    met = drc == 0 and unrouted == 0 and min(slacks) >= 0 and equivalence == "equivalent"
    return [unit, commit, "final report", cells, f"{area:.1f}", macros,
            *[f"{value:.1f}" for value in slacks], unrouted, drc, equivalence,
            "pass" if met else "fail"], None


def main():
    root = Path(sys.argv[1])
    header = ["unit", "RTL", "stage", "cells", "area (um2)", "macros",
              *[f"{corner} {check}" for corner in CORNERS for check in CHECKS],
              "unrouted", "DRC", "equivalence", "result"]
    rows = []
    failed = []
    for unit in sys.argv[2:]:
        try:
            row, missing = unit_row(root, unit)
            rows.append(row)
            if missing:
                failed.append(f"{unit}: {missing}")
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            rows.append([unit] + ["-"] * (len(header) - 2) + ["no report"])
            failed.append(f"{unit}: {error}")
    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).rjust(width) for value, width in zip(row, widths)))
    if any(str(row[6]).endswith("*") for row in rows):
        print("* slack of the flow's own timing at the slow corner after the last stage reached")
    for line in failed:
        print(line)
    return 0 if all(row[-1] == "pass" for row in rows) else 1


if __name__ == "__main__":
    sys.exit(main())
