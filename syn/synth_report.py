#!/usr/bin/env python3
"""Figures of one synthesis run of Jerez-ICE, from the flow's netlist, its statistics and OpenSTA.

Reads the hierarchical netlist that Yosys wrote (1_2_yosys.v) with the cell areas of the Liberty
files, the "figure" lines of syn/sta.tcl and the flow's synth_stat.txt (whose total area and cell
count must agree with the netlist's), and writes the report. Exits 1 when a figure is missing, and 2 (after writing the report, which
then ends with the failing figures) when a setup slack is negative: register to register at
either clock, the crossings' bound, any path with port delays, or the fast corner's register to
register paths. Hold slack before placement, with ideal clocks, is reported and does not fail
the run (clock tree synthesis sets the skew that decides it).

Flops with an enable are counted from the netlist's flop names: the flow names each flop after
its register and the Yosys cell type it had before flop mapping, and $_DFFE_, $_SDFFE_ and
$_SDFFCE_ are the types with an enable, which dfflibmap turns into a flop with a feedback
multiplexer (the flow inserts no clock gate). Flops without such a name are counted apart.
"""
import argparse
import gzip
import re
import sys

GE_CELL = "NAND2x1_ASAP7_75t_R"
GE_AREA = 0.08748
ENABLE_TYPES = re.compile(r"\$_(DFFE|SDFFE|SDFFCE|DFFSRE|ALDFFE)_[A-Z0-9]*_")
PLAIN_TYPES = re.compile(r"\$_(DFF|SDFF|DFFSR|ALDFF)_[A-Z0-9]*_")
INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")


def read_liberty(paths):
    """Area and kind (flop, latch, icg, macro, comb) of every Liberty cell."""
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as f:
            text = f.read()
        starts = [m for m in re.finditer(r"\bcell\s*\(\s*\"?([\w$]+)\"?\s*\)", text)]
        macro_lib = "fake" in path.rsplit("/", 1)[-1]
        for i, m in enumerate(starts):
            body = text[m.end():starts[i + 1].start() if i + 1 < len(starts) else len(text)]
            area = re.search(r"\barea\s*:\s*([0-9.eE+-]+)", body)
            if not area:
                continue
            if macro_lib:
                kind = "macro"
            elif "clock_gating_integrated_cell" in body:
                kind = "icg"
            elif re.search(r"\bff\s*\(", body):
                kind = "flop"
            elif re.search(r"\blatch\s*\(", body):
                kind = "latch"
            else:
                kind = "comb"
            cells[m.group(1)] = (float(area.group(1)), kind)
    return cells


def read_netlist(path):
    """Cell instances of every module: {module: [(type, instance name)]}."""
    modules = {}
    current = None
    with open(path) as f:
        for line in f:
            if line.startswith("module "):
                current = line[7:].split("(", 1)[0].strip().lstrip("\\")
                modules[current] = []
            elif line.startswith("endmodule"):
                current = None
            elif current is not None:
                m = INSTANCE.match(line)
                if m and m.group(1) not in ("module", "wire", "input", "output", "assign"):
                    modules[current].append((m.group(1).lstrip("\\"), m.group(2).lstrip("\\")))
    return modules


class Totals:
    def __init__(self):
        self.cells = 0
        self.area = 0.0
        self.macro_area = 0.0
        self.by_kind = {}
        self.by_type = {}
        self.enable_flops = 0
        self.plain_flops = 0
        self.unnamed_flops = 0

    def add(self, other, times=1):
        self.cells += times * other.cells
        self.area += times * other.area
        self.macro_area += times * other.macro_area
        self.enable_flops += times * other.enable_flops
        self.plain_flops += times * other.plain_flops
        self.unnamed_flops += times * other.unnamed_flops
        for d, o in ((self.by_kind, other.by_kind), (self.by_type, other.by_type)):
            for k, v in o.items():
                d[k] = d.get(k, 0) + times * v


def module_totals(name, modules, lib, memo):
    if name in memo:
        return memo[name]
    t = Totals()
    for ctype, iname in modules[name]:
        if ctype in modules:
            t.add(module_totals(ctype, modules, lib, memo))
            continue
        if ctype not in lib:
            sys.exit(f"synth_report: cell {ctype} of {name} is in no Liberty file")
        area, kind = lib[ctype]
        t.cells += 1
        t.area += area
        if kind == "macro":
            t.macro_area += area
        t.by_kind[kind] = t.by_kind.get(kind, 0) + 1
        t.by_type[ctype] = t.by_type.get(ctype, 0) + 1
        if kind == "flop":
            if ENABLE_TYPES.search(iname):
                t.enable_flops += 1
            elif PLAIN_TYPES.search(iname):
                t.plain_flops += 1
            else:
                t.unnamed_flops += 1
    memo[name] = t
    return t


def slack_text(value):
    return "none (no such clock or path in this design)" if value == "none" else value


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--netlist", required=True)
    ap.add_argument("--top", required=True)
    ap.add_argument("--libs", required=True, help="Liberty files, space separated")
    ap.add_argument("--stat", required=True, help="the flow's synth_stat.txt")
    ap.add_argument("--sta", required=True, help="the log of syn/sta.tcl, slow corner")
    ap.add_argument("--sta-bc", required=True, help="the log of syn/sta.tcl, fast corner")
    ap.add_argument("--title", required=True)
    ap.add_argument("--settings", required=True)
    ap.add_argument("--out", required=True)
    args = ap.parse_args()

    lib = read_liberty(args.libs.split())
    if GE_CELL not in lib or abs(lib[GE_CELL][0] - GE_AREA) > 1e-6:
        sys.exit(f"synth_report: {GE_CELL} is not {GE_AREA} um^2 in the Liberty files")
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        sys.exit(f"synth_report: module {args.top} not in {args.netlist}")
    memo = {}
    total = module_totals(args.top, modules, lib, memo)

    # The flow's own statistics must agree with the netlist read here
    stat = open(args.stat).read()
    top_re = re.escape(args.top)
    # Hierarchical statistics end with the top module's total; flat ones have one module
    m_area = (re.search(r"Chip area for top module '\\?%s': ([0-9.]+)" % top_re, stat)
              or re.search(r"Chip area for module '\\?%s': ([0-9.]+)" % top_re, stat))
    if not m_area:
        sys.exit(f"synth_report: no area of {args.top} in {args.stat}")
    if abs(float(m_area.group(1)) - total.area) > 1e-6 * max(total.area, 1.0) + 1e-3:
        sys.exit(f"synth_report: area {total.area:.3f} from the netlist, {m_area.group(1)} "
                 f"in {args.stat}")

    hier = stat.split("=== design hierarchy ===")
    m_cells = (re.search(r"^\s+(\d+)\s+\S+\s+%s$" % top_re, hier[1], re.M) if len(hier) > 1
               else re.search(r"^\s+(\d+)\s+\S+\s+cells$", stat, re.M))
    if not m_cells or int(m_cells.group(1)) != total.cells:
        sys.exit(f"synth_report: {total.cells} cells in the netlist, "
                 f"{m_cells.group(1) if m_cells else 'no count'} in {args.stat}")

    names = ["reg2reg_core_clk", "reg2reg_apb_clk", "group_core_clk", "group_apb_clk", "cdc",
             "cdc_other", "hold_core_clk"]
    corner = {}
    for path in (args.sta, args.sta_bc):
        corner[path] = dict(re.findall(r"^figure (\S+) (\S+)$", open(path).read(), re.M))
        missing = [n for n in names if n not in corner[path]]
        if missing:
            sys.exit(f"synth_report: no figure {', '.join(missing)} in {path}")
    figures, fast = corner[args.sta], corner[args.sta_bc]
    if fast["reg2reg_core_clk"] == "none" or fast["hold_core_clk"] == "none":
        sys.exit("synth_report: no timed path of core_clk at the fast corner")
    slacks = [float(figures[n]) for n in ("group_core_clk", "group_apb_clk", "cdc")
              if figures[n] != "none"]
    if not slacks or figures["reg2reg_core_clk"] == "none":
        sys.exit("synth_report: no timed path of core_clk")
    worst_all = f"{min(slacks):.1f}"

    flops = total.by_kind.get("flop", 0)
    flop_types = ", ".join(f"{n} {t}" for t, n in sorted(total.by_type.items())
                           if lib[t][1] == "flop")
    macros = ", ".join(f"{n} {t}" for t, n in sorted(total.by_type.items())
                       if lib[t][1] == "macro") or "none"
    std_area = total.area - total.macro_area

    lines = [
        args.title,
        args.settings,
        "worst setup slack, register to register, core_clk (ps): "
        + slack_text(figures["reg2reg_core_clk"]),
        "worst setup slack, register to register, apb_clk (ps): "
        + slack_text(figures["reg2reg_apb_clk"]),
        "worst slack of the clock-domain crossings, max delay one core period (ps): "
        + slack_text(figures["cdc"]),
        "timed paths between the clocks outside the crossings' data words and synchronizers: "
        + figures["cdc_other"] + (" (must be 0)" if figures["cdc_other"] != "none" else ""),
        "worst setup slack, all paths with port delays (ps): " + worst_all,
        "fast corner (BC): worst setup slack, register to register, core_clk (ps): "
        + slack_text(fast["reg2reg_core_clk"]),
        "fast corner (BC): worst hold slack, register to register, core_clk, ideal clocks (ps): "
        + slack_text(fast["hold_core_clk"]),
        "slow corner (WC): worst hold slack, register to register, core_clk, ideal clocks (ps): "
        + slack_text(figures["hold_core_clk"]),
        f"cells: {total.cells}",
        f"area (um^2): {total.area:.1f} (standard cells {std_area:.1f}, "
        f"macros {total.macro_area:.1f})",
        f"standard-cell area (kGE, 1 GE = {GE_CELL}, {GE_AREA} um^2): "
        f"{std_area / GE_AREA / 1000:.1f}",
        f"flops: {flops} ({flop_types or 'none'})",
        f"flops with an enable and no ICG (feedback multiplexer): {total.enable_flops} of "
        f"{flops} ({total.plain_flops} without enable, {total.unnamed_flops} unnamed and not "
        "classified)",
        f"ICG cells: {total.by_kind.get('icg', 0)}",
        f"latches: {total.by_kind.get('latch', 0)}",
        f"macros: {macros}",
        "area by submodule (um^2 with its submodules; modules the flow kept, top-level first):",
    ]

    def walk(name, depth):
        subs = {}
        for ctype, iname in modules[name]:
            if ctype in modules:
                subs[iname] = ctype
        for iname, ctype in sorted(subs.items(), key=lambda kv: -memo[kv[1]].area):
            t = memo[ctype]
            lines.append(f"  {'  ' * depth}{iname:<{40 - 2 * depth}} {t.area:>12.1f} "
                         f"{100.0 * t.area / total.area:5.1f} %  {t.cells} cells")
            walk(ctype, depth + 1)

    walk(args.top, 0)
    own = Totals()
    for ctype, iname in modules[args.top]:
        if ctype not in modules:
            area, _ = lib[ctype]
            own.area += area
            own.cells += 1
    lines.append(f"  {'(logic of ' + args.top + ' itself)':<40} {own.area:>12.1f} "
                 f"{100.0 * own.area / total.area:5.1f} %  {own.cells} cells")
    setup = [("slow corner, register to register, core_clk", figures["reg2reg_core_clk"]),
             ("slow corner, register to register, apb_clk", figures["reg2reg_apb_clk"]),
             ("slow corner, crossings' bound", figures["cdc"]),
             ("slow corner, all paths with port delays", worst_all),
             ("fast corner, register to register, core_clk", fast["reg2reg_core_clk"])]
    failing = [f"{what}: {value} ps" for what, value in setup
               if value != "none" and float(value) < 0.0]
    lines.append("setup check (every setup slack at least 0): "
                 + ("FAIL, " + "; ".join(failing) if failing else "PASS"))
    with open(args.out, "w") as f:
        f.write("\n".join(lines) + "\n")
    if failing:
        sys.exit(2)


if __name__ == "__main__":
    main()
