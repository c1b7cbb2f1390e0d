#!/usr/bin/env python3
# ============================================================================
# path_groups.py : worst endpoints grouped by start and end unit
# ============================================================================
import argparse
import re
import sys
from pathlib import Path

INSTANCE = re.compile(
    r"\b(jl2_\w+)\s*(?:#\s*\((?:[^()]|\((?:[^()]|\([^()]*\))*\))*\))?\s*(u_\w+)\s*(?:\[[^\]]*\]\s*)?\(")


class ReportError(Exception):
    pass


# ============================================================================
# Instance tree
# ============================================================================
def instance_map(rtl_dir):
    children = {}
    for source in sorted(Path(rtl_dir).rglob("jl2_*.v")):
        text = re.sub(r"//[^\n]*", "", source.read_text())
        text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
        for module in re.finditer(r"\bmodule\s+(jl2_\w+)(.*?)\bendmodule\b", text, flags=re.S):
            names = children.setdefault(module.group(1), {})
            for match in INSTANCE.finditer(module.group(2)):
                names[match.group(2)] = match.group(1)
    if "jl2_top" not in children:
        raise ReportError(f"no jl2_top module under {rtl_dir}")
    return children


def unit_of(name, children):
    """Unit that holds a start or end point, by the deepest RTL instance."""
    if "/" not in name:
        return "port"
    module = parent = "jl2_top"
    for part in re.split(r"[./]", name.rsplit("/", 1)[0]):
        part = re.sub(r"\[.*\]$", "", part)
        child = children.get(module, {}).get(part)
        if child is not None:
            parent, module = module, child
    if module == "jl2_top":
        return "top"
    # RAM wrappers are named after the unit that holds them
    if module == "jl2_sram_1r1w":
        return parent[len("jl2_"):] + "_ram"
    return module[len("jl2_"):]


# ============================================================================
# Path list
# ============================================================================
def read_paths(path):
    if not path.is_file():
        raise ReportError(f"missing path list {path}")
    section = None
    paths = []
    ended = False
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            section = line[3:].strip()
            ended = ended or section == "end"
            continue
        if section != "paths" or not line.strip():
            continue
        fields = line.split()
        if len(fields) not in (4, 5):
            raise ReportError(f"{path}: cannot parse path line '{line}'")
        try:
            slack = float(fields[0])
            depth = int(fields[1])
        except ValueError:
            raise ReportError(f"{path}: cannot parse path line '{line}'")
        cells = fields[4].split(",") if len(fields) == 5 else []
        paths.append((slack, depth, fields[2], fields[3], cells))
    if not ended:
        raise ReportError(f"{path}: section 'end' missing")
    if not paths:
        raise ReportError(f"{path}: no paths listed")
    return paths


def main():
    parser = argparse.ArgumentParser(description="Group timing endpoints by start and end unit")
    parser.add_argument("paths", type=Path, help="jl2_synth_paths.rpt")
    parser.add_argument("--rtl", default="rtl", help="RTL folder for the instance tree")
    parser.add_argument("--cells", action="store_true", help="print the cells of each group's worst path")
    args = parser.parse_args()
    try:
        children = instance_map(args.rtl)
        paths = read_paths(args.paths)
    except ReportError as error:
        print(f"path_groups: {error}", file=sys.stderr)
        return 1

    groups = {}
    for path in paths:
        key = (unit_of(path[2], children), unit_of(path[3], children))
        groups.setdefault(key, []).append(path)

    failing = sum(1 for path in paths if path[0] < 0)
    print(f"{len(paths)} endpoints, {failing} failing, slack {paths[0][0]:.1f} to {paths[-1][0]:.1f} ps")
    print(f"{'start unit':<14} {'end unit':<14} {'endpoints':>9} {'failing':>7} {'worst':>9} {'depth':>5}  worst start -> worst end")
    ordered = sorted(groups.items(), key=lambda item: min(path[0] for path in item[1]))
    for (start_unit, end_unit), members in ordered:
        worst = min(members, key=lambda path: path[0])
        count_failing = sum(1 for path in members if path[0] < 0)
        print(f"{start_unit:<14} {end_unit:<14} {len(members):>9} {count_failing:>7} "
              f"{worst[0]:>9.1f} {worst[1]:>5}  {worst[2]} -> {worst[3]}")
        if args.cells:
            types = [re.sub(r"_ASAP7_\w+$", "", cell.rsplit(":", 1)[-1]) for cell in worst[4]]
            print(f"{'':>16}cells: {' '.join(types)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
