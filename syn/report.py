#!/usr/bin/env python3
import argparse
import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

# Targets of the requirements
AREA_RATIO_LIMIT = 1.2
SNAPSHOT_FLOP_LIMIT = 700

# Registers whose names begin so hold one equal slice per snapshot. The valid
# register has one bit per snapshot and gives their number.
SNAPSHOT_PREFIX = "snap_"
SNAPSHOT_VALID = ("u_recovery", "snap_valid_q")

# Estimates of the architecture (design review, DR-6) and the groups that measure them
ESTIMATES = (
    ("R2 assignment and select", ("r2", "r2_assign")),
    ("R1 map read and forwarding", ("r1", "r1_map_read", "r1_forward")),
    ("C2 commit update", ("c2",)),
    ("Snapshot restore", ("recovery_restore",)),
)

# Figures of an earlier release, printed beside the plain build
RELEASE_FIGURES = Path(__file__).resolve().parent / "plain_release.tsv"

# Area budget of the features by part, and the build it applies to
BUDGET_FIGURES = Path(__file__).resolve().parent / "area_budget.tsv"
BUDGET_BUILD = "default"
BUDGET_SHARES = ("all", "macros", "logic")
RELEASE_NAME = "plain renamer release"
MAP_TABLE = "u_map_table"

# A register inside a generate block is named after the block, as in gen_snap[3].snap_int_q[7].
GENERATE_SCOPE = re.compile(r"^(?:[A-Za-z_][\w$]*\[\d+\]\.)+")
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
MODULE = re.compile(r"^\s*module\s+([\w$]+)")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "reg"}


class ReportError(Exception):
    pass


# FIGURES
def read_figures(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    figures = {"unit": {}, "unit_macros": {}, "path": {}, "gate_check": [], "feedthrough": []}
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        fields = line.split("\t")
        kind = fields[0]
        try:
            if kind == "unit":
                figures["unit"][fields[1]] = (float(fields[2]), int(fields[3]))
            elif kind == "unit_macros":
                figures["unit_macros"][fields[1]] = (float(fields[2]), int(fields[3]))
            elif kind == "path":
                figures["path"][fields[1]] = {
                    "slack": float(fields[2]),
                    "levels": int(fields[3]),
                    "start": fields[4],
                    "end": fields[5],
                    "title": fields[6],
                }
            elif kind == "estimate":
                figures["estimate"] = (float(fields[1]), fields[2], fields[3])
            elif kind == "hold":
                figures["hold"] = (fields[1], fields[2])
            elif kind == "clock_gates":
                figures["clock_gates"] = (int(fields[1]), fields[2])
            elif kind in ("gate_check", "feedthrough"):
                figures[kind].append((float(fields[1]), fields[2], fields[3]))
            elif kind in ("port_to_port", "reset_to_port"):
                figures[kind] = int(fields[1])
            elif kind in ("build", "period", "cells", "registers", "area_total", "seconds"):
                figures[kind] = fields[1]
            else:
                raise ValueError(kind)
        except (IndexError, ValueError) as error:
            raise ReportError(f"{path}:{number}: unreadable line ({error})") from error
    for kind in (
        "build", "period", "cells", "registers", "area_total", "seconds", "estimate", "hold",
        "clock_gates", "port_to_port", "reset_to_port",
    ):
        if kind not in figures:
            raise ReportError(f"{path} has no {kind} figure")
    if not figures["unit"] or not figures["path"]:
        raise ReportError(f"{path} has no unit areas or no paths")
    if figures["clock_gates"][0] > 0 and not figures["gate_check"]:
        raise ReportError(f"{path} has clock gates but no timed clock-gating check")
    if len(figures["feedthrough"]) != figures["port_to_port"] + figures["reset_to_port"]:
        raise ReportError(f"{path}: the port-to-port paths listed disagree with their counts")
    for unit, (area, _) in figures["unit_macros"].items():
        if unit not in figures["unit"] or area > figures["unit"][unit][0]:
            raise ReportError(f"{path}: macros of {unit} do not fit within the unit's area")
    return figures


def read_budget(path):
    """Parts of the area budget: name, unit instance, share of the unit and budget."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    parts = []
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        try:
            if fields[0] != "part" or len(fields) != 5 or fields[3] not in BUDGET_SHARES:
                raise ValueError(fields[0])
            parts.append({"name": fields[1], "unit": fields[2], "share": fields[3], "budget": float(fields[4])})
        except ValueError as error:
            raise ReportError(f"{path}:{number}: unreadable line ({error})") from error
    if not parts:
        raise ReportError(f"{path} names no part")
    if len({(part["unit"], part["share"]) for part in parts}) != len(parts):
        raise ReportError(f"{path} names one share of a unit twice")
    return parts


def read_release(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    release = {"unit": {}}
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        try:
            if fields[0] == "unit" and len(fields) == 3:
                release["unit"][fields[1]] = float(fields[2])
            elif fields[0] in ("area_total", "snapshot_flops") and len(fields) == 2:
                release[fields[0]] = float(fields[1])
            else:
                raise ValueError(fields[0])
        except ValueError as error:
            raise ReportError(f"{path}:{number}: unreadable line ({error})") from error
    for kind in ("area_total", "snapshot_flops"):
        if kind not in release:
            raise ReportError(f"{path} has no {kind} figure")
    if MAP_TABLE not in release["unit"]:
        raise ReportError(f"{path} has no area of {MAP_TABLE}")
    return release


# NETLIST
def read_netlist(path, flop_cell):
    """Flops by register name in each module, and the unit instances of the top."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    flops = defaultdict(Counter)
    instances = defaultdict(list)
    module = None
    for line in path.open(encoding="utf-8"):
        found = MODULE.match(line)
        if found:
            module = found.group(1)
            continue
        found = INSTANCE.match(line)
        if not found or found.group(1) in KEYWORDS or module is None:
            continue
        cell, name = found.group(1), found.group(2).lstrip("\\")
        if flop_cell.match(cell):
            flops[module][re.split(r"[\[$]", GENERATE_SCOPE.sub("", name), maxsplit=1)[0]] += 1
        else:
            instances[module].append((cell, name))
    return flops, instances


def unit_macros(instances, top, macro_cell):
    """RAM macros by unit instance, with nested modules counted in."""

    def total(module):
        count = 0
        for cell, _ in instances.get(module, []):
            if macro_cell.match(cell):
                count += 1
            elif cell in instances:
                count += total(cell)
        return count

    return {name: total(cell) for cell, name in instances.get(top, []) if cell in instances}


def unit_flops(flops, instances, top):
    """Flops by unit instance and register name, with nested modules counted in."""

    def total(module, into):
        for register, count in flops.get(module, {}).items():
            into[register] += count
        for cell, _ in instances.get(module, []):
            if cell in flops or cell in instances:
                total(cell, into)

    units = {}
    modules = {}
    for cell, name in instances.get(top, []):
        if cell in flops or cell in instances:
            units[name] = Counter()
            modules[name] = cell
            total(cell, units[name])
    units["top"] = Counter(flops.get(top, {}))
    return units, modules


def snapshot_flops(units):
    unit, register = SNAPSHOT_VALID
    snapshots = units.get(unit, {}).get(register, 0)
    if snapshots == 0:
        raise ReportError(f"no flop of {unit}/{register} in the netlist")
    rows = []
    for unit_name in sorted(units):
        for register, count in sorted(units[unit_name].items()):
            if register.startswith(SNAPSHOT_PREFIX):
                rows.append((unit_name, register, count, count / snapshots))
    return snapshots, rows


# REPORT
def format_table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    lines = []
    for row in [header] + rows:
        cells = []
        for i, value in enumerate(row):
            text = str(value)
            cells.append(text.ljust(widths[i]) if i == 0 or not is_number(text) else text.rjust(widths[i]))
        lines.append("  ".join(cells).rstrip())
    lines.insert(1, "  ".join("-" * width for width in widths))
    return lines


def is_number(text):
    try:
        float(text)
    except ValueError:
        return False
    return True


def verdict(met):
    return "met" if met else "MISSED"


def share_area(figures, unit, share):
    area = figures["unit"].get(unit, (0.0, 0))[0]
    macros = figures["unit_macros"].get(unit, (0.0, 0))[0]
    return {"all": area, "macros": macros, "logic": area - macros}[share]


def budget_report(builds, base, data, budget):
    if BUDGET_BUILD not in builds:
        raise ReportError(f"the area budget applies to build {BUDGET_BUILD}, which was not synthesized")
    figures = data[BUDGET_BUILD]["figures"]
    plain = data[base]["figures"]
    for part in budget:
        if part["unit"] not in figures["unit"]:
            raise ReportError(f"build {BUDGET_BUILD} has no unit {part['unit']} for part {part['name']}")
        if part["share"] != "all" and part["unit"] not in figures["unit_macros"]:
            raise ReportError(f"build {BUDGET_BUILD} has no macros in {part['unit']} for part {part['name']}")
    lines = [f"Area budget of the features, build {BUDGET_BUILD} less build {base} by part (um2)"]
    rows = []
    for part in budget:
        now = share_area(figures, part["unit"], part["share"]) - share_area(plain, part["unit"], part["share"])
        share = "" if part["share"] == "all" else part["share"]
        rows.append([part["name"], part["unit"], share, f"{now:.1f}", f"{part['budget']:.0f}",
                     "met" if now <= part["budget"] else "over"])
    budgeted = {part["unit"] for part in budget}
    other = [unit for unit in sorted(set(figures["unit"]) | set(plain["unit"])) if unit not in budgeted]
    other_now = sum(share_area(figures, unit, "all") - share_area(plain, unit, "all") for unit in other)
    rows.append(["other units", ", ".join(other), "", f"{other_now:.1f}", "0",
                 "met" if other_now <= 0 else "over"])
    total_now = float(figures["area_total"]) - float(plain["area_total"])
    total_budget = sum(part["budget"] for part in budget)
    rows.append(["total", "", "", f"{total_now:.1f}", f"{total_budget:.0f}",
                 "met" if total_now <= total_budget else "over"])
    lines += format_table(["part", "unit", "share", "now", "budget", "verdict"], rows)
    ratio = float(figures["area_total"]) / float(plain["area_total"])
    lines.append(f"Build {BUDGET_BUILD} is {ratio:.3f} times build {base}, against at most {AREA_RATIO_LIMIT}: "
                 f"{verdict(ratio <= AREA_RATIO_LIMIT)}")
    return lines


def build_report(top, corner, builds, base, data, release, budget):
    lines = []
    failures = []
    first = data[builds[0]]["figures"]
    lines.append(f"Synthesis of {top}, {corner}, clock period {float(first['period']):g} ps")
    for build in builds:
        figures = data[build]["figures"]
        lines.append(
            f"  {build} ({figures['build']}): {figures['cells']} cells, {figures['registers']} flops, "
            f"{figures['seconds']} s"
        )
    lines.append("")

    # AREA
    lines.append("Cell area by unit (um2) and flops")
    units = sorted(set().union(*(data[build]["figures"]["unit"] for build in builds)))
    rows = []
    for unit in units:
        module = data[builds[0]]["modules"].get(unit, "")
        row = [unit, module]
        for build in builds:
            area, flop_count = data[build]["figures"]["unit"].get(unit, (0.0, 0))
            row += [f"{area:.1f}", flop_count]
        rows.append(row)
    total_row = ["total", ""]
    for build in builds:
        figures = data[build]["figures"]
        total_row += [f"{float(figures['area_total']):.1f}", figures["registers"]]
    rows.append(total_row)
    header = ["unit", "module"]
    for build in builds:
        header += [f"{build} area", f"{build} flops"]
    lines += format_table(header, rows)
    lines.append("")

    area = {build: float(data[build]["figures"]["area_total"]) for build in builds}
    for build in builds:
        if build == base:
            continue
        ratio = area[build] / area[base]
        lines.append(
            f"Area ratio {build} / {base}: {ratio:.3f} against at most {AREA_RATIO_LIMIT}: "
            f"{verdict(ratio <= AREA_RATIO_LIMIT)}"
        )
        same_size = all(
            data[build]["figures"][kind] == data[base]["figures"][kind] for kind in ("cells", "registers", "area_total")
        )
        if same_size:
            lines.append(f"Note that {build} and {base} give netlists of the same size, so no feature adds area yet.")
    lines.append("")

    # BUDGET
    lines += budget_report(builds, base, data, budget)
    lines.append("")

    # SNAPSHOTS
    for build in builds:
        snapshots, rows = data[build]["snapshot"]
        per_snapshot = sum(row[3] for row in rows)
        lines.append(f"Flops of one snapshot, build {build} ({snapshots} snapshots)")
        lines += format_table(
            ["unit", "register", "flops", "per snapshot"],
            [[unit, register, count, f"{share:g}"] for unit, register, count, share in rows],
        )
        lines.append(
            f"One snapshot holds {per_snapshot:g} flops against at most {SNAPSHOT_FLOP_LIMIT}: "
            f"{verdict(per_snapshot <= SNAPSHOT_FLOP_LIMIT)}"
        )
        lines.append("")
    lines += [
        "Flops are counted in the netlist as instances of flip-flop cells, by the register",
        f"that names them. Each register whose name begins with {SNAPSHOT_PREFIX} holds one equal",
        "slice per snapshot. Their flops are divided by the number of snapshots, which is",
        f"the number of {'/'.join(SNAPSHOT_VALID)} flops. Bits that synthesis found constant",
        "have no flop and are not counted.",
        "",
    ]

    # AGAINST THE RELEASE
    plain = data[base]["figures"]
    lines.append(f"Build {base} by unit against the {RELEASE_NAME} (um2)")
    rows = []
    for unit in sorted(set(release["unit"]) | set(plain["unit"])):
        module = data[base]["modules"].get(unit, "")
        now = plain["unit"].get(unit, (0.0, 0))[0]
        if unit in release["unit"]:
            before = release["unit"][unit]
            rows.append([unit, module, f"{before:.0f}", f"{now:.1f}", f"{now - before:+.1f}"])
        else:
            rows.append([unit, module, "-", f"{now:.1f}", "-"])
    total = float(plain["area_total"])
    rows.append(["total", "", f"{release['area_total']:.0f}", f"{total:.1f}", f"{total - release['area_total']:+.1f}"])
    lines += format_table(["unit", "module", "release", "now", "change"], rows)
    lines.append("Units that the release table does not list show a dash.")
    lines.append("")

    lines.append(f"Map table ({MAP_TABLE}) against the {RELEASE_NAME}")
    rows = []
    for build in builds:
        area, flop_count = data[build]["figures"]["unit"].get(MAP_TABLE, (0.0, 0))
        snapshots, snapshot_rows = data[build]["snapshot"]
        per_snapshot = sum(row[3] for row in snapshot_rows)
        rows.append([build, f"{area:.1f}", flop_count, f"{per_snapshot:g}"])
    rows.append([RELEASE_NAME, f"{release['unit'][MAP_TABLE]:.0f}", "-", f"{release['snapshot_flops']:g}"])
    lines += format_table(["build", "area", "flops", "flops per snapshot (all units)"], rows)
    lines.append("")

    # CLOCK GATES
    lines.append("Snapshot clock gates and their clock-gating checks (enable setup at the gate, slack in ps)")
    for build in builds:
        figures = data[build]["figures"]
        snapshots = data[build]["snapshot"][0]
        count, cell = figures["clock_gates"]
        # Every unit that keeps snapshots gates each of its snapshot banks once
        met = snapshots > 0 and count > 0 and count % snapshots == 0
        banks = count // snapshots if snapshots else 0
        lines.append(f"  {build}: {count} gates of {cell} for {snapshots} snapshots in {banks} units: "
                     f"{'met' if met else 'FAILED'}")
        if not met:
            failures.append(f"build {build} has {count} clock gates, not a whole number per snapshot")
        if figures["gate_check"]:
            slack, start, end = min(figures["gate_check"])
            lines.append(
                f"  {build}: {len(figures['gate_check'])} enables timed, worst slack {slack:.1f} "
                f"from {start} to {end}: {verdict(slack >= 0)}"
            )
    lines.append("")

    # PORT TO PORT
    lines.append("Paths from an input to an output without a flop, every input and output bit, reset included")
    for build in builds:
        figures = data[build]["figures"]
        paths = figures["feedthrough"]
        if not paths:
            lines.append(f"  {build}: none found: passed")
            continue
        outputs = sorted({end for _, _, end in paths})
        lines.append(
            f"  {build}: FAILED, {len(outputs)} output bits reached ({figures['port_to_port']} from inputs, "
            f"{figures['reset_to_port']} from the reset)"
        )
        for slack, start, end in sorted(paths)[:8]:
            lines.append(f"    {start} to {end}, slack {slack:.1f}")
        if len(paths) > 8:
            lines.append(f"    and {len(paths) - 8} more")
        failures.append(f"build {build} has {len(paths)} paths from an input to an output without a flop")
    lines.append("")

    # TIMING
    for build in builds:
        path = data[build]["figures"]["path"]["all"] if "all" in data[build]["figures"]["path"] else None
        if path is None:
            raise ReportError(f"build {build} has no path group all")
        lines.append(
            f"Worst setup slack, build {build}: {path['slack']:.1f} ps, from {path['start']} to {path['end']}: "
            f"{verdict(path['slack'] >= 0)}"
        )
    lines.append("")
    lines.append("Path groups")
    for group, path in first["path"].items():
        lines.append(f"  {group}: {path['title']}")
    lines.append("")
    for build in builds:
        figures = data[build]["figures"]
        lines.append(f"Worst setup path of each group, build {build} (slack in ps)")
        rows = []
        for group, path in figures["path"].items():
            rows.append(
                [group, f"{path['slack']:.1f}", path["levels"], verdict(path["slack"] >= 0), path["start"], path["end"]]
            )
        lines += format_table(["group", "slack", "levels", "verdict", "start", "end"], rows)
        slack, start, end = figures["estimate"]
        lines.append("Levels count the cells of a path after its launching flop, buffers included.")
        lines.append("These slacks take the clock as ideal and wire loads by fan-out alone. By the")
        lines.append(f"estimate of wires, clock tree and port buffers the worst path has {slack:.1f} ps,")
        lines.append(f"from {start} to {end}.")
        hold_slack, hold_note = figures["hold"]
        lines.append(f"Hold is not timed: {hold_note}." if hold_slack == "none" else f"Worst hold slack: {hold_slack} ps.")
        lines.append("")

    # ESTIMATES
    lines.append("Timing estimates of the architecture (DR-6), by the worst slack of their groups")
    rows = []
    for build in builds:
        paths = data[build]["figures"]["path"]
        for name, groups in ESTIMATES:
            missing = [group for group in groups if group not in paths]
            if missing:
                raise ReportError(f"build {build} has no path group {', '.join(missing)}")
            worst = min(groups, key=lambda group: paths[group]["slack"])
            path = paths[worst]
            rows.append([build, name, worst, f"{path['slack']:.1f}", path["levels"], verdict(path["slack"] >= 0)])
    lines += format_table(["build", "estimate", "worst group", "slack", "levels", "verdict"], rows)
    if failures:
        lines.append("")
        lines += [f"FAILED: {failure}" for failure in failures]
    return lines, failures


def main():
    parser = argparse.ArgumentParser(description="Area, snapshot flops and path slacks of the synthesized builds")
    parser.add_argument("--out", required=True, type=Path, help="folder with one subfolder per build")
    parser.add_argument("--base", required=True, help="the build with both features out")
    parser.add_argument("--top", default="rmr_rat")
    parser.add_argument("--corner", default="slow corner", help="libraries and corner, for the title")
    parser.add_argument("--flop-cells", default="^DFF", help="regular expression of flip-flop cell names")
    parser.add_argument("--macro-cells", default="^fake(ram|regfile)",
                        help="regular expression of RAM macro names, which synthesis counts with the flops")
    parser.add_argument("builds", nargs="+")
    args = parser.parse_args()

    if args.base not in args.builds:
        parser.error("the base build must be one of the builds")
    flop_cell = re.compile(args.flop_cells)
    macro_cell = re.compile(args.macro_cells)
    data = {}
    try:
        release = read_release(RELEASE_FIGURES)
        budget = read_budget(BUDGET_FIGURES)
        for build in args.builds:
            folder = args.out / build
            figures = read_figures(folder / "figures.tsv")
            flops, instances = read_netlist(folder / "netlist.v", flop_cell)
            units, modules = unit_flops(flops, instances, args.top)
            if len(units) < 2:
                raise ReportError(f"build {build}: no unit instance in module {args.top}")
            # The netlist count must agree with the flops that synthesis reports per unit, which
            # take in the RAM macros as sequential cells.
            macros = unit_macros(instances, args.top, macro_cell)
            for unit in set(units) | set(figures["unit"]):
                counted = sum(units.get(unit, Counter()).values()) + macros.get(unit, 0)
                reported = figures["unit"].get(unit, (0.0, 0))[1]
                if counted != reported:
                    raise ReportError(
                        f"build {build}: {unit} has {counted} flops in the netlist "
                        f"and {reported} in the figures"
                    )
                macro_count = figures["unit_macros"].get(unit, (0.0, 0))[1]
                if macro_count != macros.get(unit, 0):
                    raise ReportError(
                        f"build {build}: {unit} has {macros.get(unit, 0)} macros in the netlist "
                        f"and {macro_count} in the figures"
                    )
            data[build] = {
                "figures": figures,
                "modules": modules,
                "snapshot": snapshot_flops(units),
            }
        lines, failures = build_report(args.top, args.corner, args.builds, args.base, data, release, budget)
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    text = "\n".join(lines) + "\n"
    (args.out / "report.txt").write_text(text, encoding="utf-8")
    print(text, end="")
    if failures:
        print(f"error: {len(failures)} synthesis checks failed", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
