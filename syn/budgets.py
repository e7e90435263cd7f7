#!/usr/bin/env python3
"""Port budgets of the layout blocks at every seam inside the tile and the bank."""

import argparse
import math
import os
import re
import subprocess
import sys
from pathlib import Path

PERIOD = 3125.0
# Share of a top-level neighbor on its side of a port (see the SDC)
IO_SHARE = 0.30
# Allowances for what synthesis does not see. Every path pays the launching
# clock tree (up to 199 ps in the block layouts), and every seam it crosses the
# port buffers and the wire on both sides. The unit is timed with both, so that
# a block that passes a path from one seam to another gets them too.
LAUNCH = 200.0
CROSSING = 150.0

# Synthesized netlist and its SDC at the slow corner
STA_READ = r"""
suppress_msg 1212
source {vars}
foreach lib $env(WC_LIB_FILES) {{
  read_liberty $lib
}}
read_verilog {netlist}
link_design {design}
read_sdc {sdc}
"""

# Every output bit of every block instance, with the flat net behind it:
# leaf driver and its arrival, leaf loads and their slack, the input bits of
# blocks and the top-level ports on it
STA_SCRIPT = STA_READ + r"""

set blocks {{{blocks}}}
set instances {{}}
proc find_blocks {{pattern}} {{
  global blocks instances
  foreach cell [get_cells -quiet $pattern] {{
    if {{![get_property $cell is_hierarchical]}} {{
      continue
    }}
    set name [get_full_name $cell]
    set module [lindex [split [get_property $cell ref_name] $] 0]
    if {{$module in $blocks}} {{
      puts "@block $name $module"
      lappend instances $name
    }} else {{
      find_blocks $name/*
    }}
  }}
}}
find_blocks *
report_worst_slack -max

proc latest {{pin}} {{
  return [expr {{max([get_property $pin arrival_max_rise], [get_property $pin arrival_max_fall])}}]
}}

proc owner {{pin}} {{
  global instances
  foreach instance $instances {{
    if {{[string first $instance/ $pin] == 0}} {{
      return $instance
    }}
  }}
  return ""
}}

# Pins on the net behind every block output bit
set seams {{}}
foreach name $instances {{
  foreach pin [get_pins $name/*] {{
    if {{[get_property $pin direction] ne "output"}} {{
      continue
    }}
    set net [get_nets -quiet -of_objects $pin]
    set connected {{}}
    if {{$net ne ""}} {{
      set iterator [$net connected_pin_iterator]
      while {{[$iterator has_next]}} {{
        lappend connected [$iterator next]
      }}
      $iterator finish
    }}
    lappend seams $name $pin $connected
  }}
}}

# Launching tree for setup, and the crossing delay from the driver to every
# load in another block
set_clock_latency -max {launch} [get_clocks i_clk]
set_clock_latency -min 0 [get_clocks i_clk]
foreach {{name pin connected}} $seams {{
  set drivers {{}}
  set loads {{}}
  foreach other $connected {{
    if {{[get_property $other is_port] || [get_property $other is_hierarchical]}} {{
      continue
    }}
    set full [get_full_name $other]
    if {{[get_property $other direction] eq "output"}} {{
      lappend drivers $other
    }} elseif {{[owner $full] ni [list $name ""]}} {{
      lappend loads $other
    }}
  }}
  if {{[llength $drivers] == 1 && [llength $loads] > 0}} {{
    foreach load $loads {{
      sta::set_assigned_delay -net -from $drivers -to $load -max {crossing}
    }}
  }}
}}
report_worst_slack -max

foreach {{name pin connected}} $seams {{
  puts "@output [get_full_name $pin]"
  foreach other $connected {{
    set direction [get_property $other direction]
    set full [get_full_name $other]
    if {{[get_property $other is_port]}} {{
      puts "@port $full $direction"
    }} elseif {{[get_property $other is_hierarchical]}} {{
      if {{$direction eq "input"}} {{
        puts "@input $full"
      }}
    }} elseif {{$direction eq "output"}} {{
      puts "@driver $full [latest $other]"
    }} elseif {{$direction eq "input"}} {{
      puts "@load $full [get_property $other slack_max]"
    }}
  }}
}}
puts "@end"
"""


# Every path from an input of a block to one of its outputs, in the block
# synthesized alone with its own SDC (and so its budget table): the worst of
# each output, with its input
CHECK_SCRIPT = STA_READ + r"""
set ends [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] -path_delay max \
            -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
foreach end $ends {{
  puts "@through [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]] [get_property $end slack]"
}}
puts "@end [llength $ends]"
"""


class BudgetError(Exception):
    pass


def require(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise BudgetError(f"missing file: {path}")
    return path


def split_pin(name):
    instance, _, port = name.rpartition("/")
    return instance, port


def number(text):
    try:
        value = float(text)
    except ValueError:
        raise BudgetError(f"unparsed number: {text!r}") from None
    return value if math.isfinite(value) else None


def run_sta(sta, work, design, platform, variant, template, name, **fields):
    """Run an OpenSTA script on the synthesis of design in the ORFS folder work."""
    work = work.resolve()
    objects = work / "objects" / platform / design / variant
    results = work / "results" / platform / design / variant
    script = objects / f"{name}.tcl"
    script.write_text(
        template.format(
            vars=require(objects / "vars.tcl"),
            netlist=require(results / "1_2_yosys.v"),
            sdc=require(results / "1_synth.sdc"),
            design=design,
            **fields,
        )
    )
    log = objects / f"{name}.log"
    with log.open("w") as out:
        status = subprocess.run([sta, "-no_init", "-no_splash", "-exit", str(script)],
                                stdout=out, stderr=subprocess.STDOUT, check=False)
    if status.returncode != 0:
        raise BudgetError(f"{sta} failed with status {status.returncode}, see {log}")
    return log


def parse(log, blocks):
    """Block instances and one record per block output bit."""
    instances = {}
    outputs = []
    ended = False
    for line in log.read_text().splitlines():
        fields = line.split()
        if not fields or not fields[0].startswith("@"):
            continue
        tag = fields[0]
        if tag == "@end":
            ended = True
        elif tag == "@block" and len(fields) == 3:
            if fields[2] in instances.values():
                raise BudgetError(f"{log}: {fields[2]} has more than one instance")
            instances[fields[1]] = fields[2]
        elif tag == "@output" and len(fields) == 2:
            outputs.append({"pin": fields[1], "drivers": [], "loads": [], "inputs": [], "ports": []})
        elif tag == "@driver" and len(fields) == 3 and outputs:
            outputs[-1]["drivers"].append((fields[1], number(fields[2])))
        elif tag == "@load" and len(fields) == 3 and outputs:
            outputs[-1]["loads"].append((fields[1], number(fields[2])))
        elif tag == "@input" and len(fields) == 2 and outputs:
            outputs[-1]["inputs"].append(fields[1])
        elif tag == "@port" and len(fields) == 3 and outputs:
            outputs[-1]["ports"].append((fields[1], fields[2]))
        else:
            raise BudgetError(f"{log}: unparsed line: {line!r}")
    if not ended:
        raise BudgetError(f"{log}: cut short")
    missing = [block for block in blocks if block not in instances.values()]
    if missing:
        raise BudgetError(f"{log}: no kept instance of {', '.join(missing)}")
    return instances, outputs


def owner(pin, instances):
    """Block instance that holds a leaf pin, or None for the glue between blocks."""
    path = pin
    while "/" in path:
        path = path.rpartition("/")[0]
        if path in instances:
            return path
    return None


def budgets(instances, outputs, notes):
    """Seam inputs and outputs of every block, as boundary times in ps.

    The seam's point is the driver's arrival plus half the crossing. The unit
    is then stretched by one factor until the seam with the least slack fills
    the cycle, so that every block keeps at least its delays in the unit's
    synthesis between its input and output budgets, also on a path that
    passes through it.
    """
    tables = {block: {"inputs": {}, "outputs": {}, "constants": set()} for block in instances.values()}
    seams = []
    for record in outputs:
        instance, port = split_pin(record["pin"])
        receivers = [pin for pin in record["inputs"] if split_pin(pin)[0] in instances]
        if not receivers:
            continue
        top_inputs = [pin for pin, direction in record["ports"] if direction == "input"]
        if len(record["drivers"]) != 1 or top_inputs:
            raise BudgetError(f"{record['pin']}: expected one leaf driver, found "
                              f"{[pin for pin, _ in record['drivers']] + top_inputs}")
        if owner(record["drivers"][0][0], instances) != instance:
            notes["feedthrough"].append(record["pin"])
        arrival = record["drivers"][0][1]
        if arrival is None:
            # A tie cell never changes, so its receivers need not time it
            notes["constant"].append(record["pin"])
            for pin in receivers:
                receiver_instance, receiver_port = split_pin(pin)
                tables[instances[receiver_instance]]["constants"].add(receiver_port)
            continue
        slacks = [slack for pin, slack in record["loads"] if owner(pin, instances) not in (instance, None)]
        slacks = [slack for slack in slacks if slack is not None]
        seams.append((record, receivers, arrival + CROSSING / 2, min(slacks) if slacks else None))

    least = min(slack for _, _, _, slack in seams if slack is not None)
    notes["least"] = least
    if least > 0:
        stretch = PERIOD / (PERIOD - least)
    else:
        notes["short"] = [record["pin"] for record, _, _, slack in seams if slack is not None and slack <= 0]
        stretch = 1.0
    notes["stretch"] = stretch

    results = []
    for record, receivers, point, slack in seams:
        instance, port = split_pin(record["pin"])
        if slack is None:
            # Nothing captures the seam, so the driver keeps its top-level share
            notes["unloaded"].append(record["pin"])
            time = max(point * stretch, (1 - IO_SHARE) * PERIOD)
        else:
            time = point * stretch
        time = round(time, 1)
        if any(direction == "output" for _, direction in record["ports"]):
            notes["top"].append(record["pin"])
            tables[instances[instance]]["outputs"][port] = min(time, (1 - IO_SHARE) * PERIOD)
        else:
            tables[instances[instance]]["outputs"][port] = time
        for pin in receivers:
            receiver_instance, receiver_port = split_pin(pin)
            tables[instances[receiver_instance]]["inputs"][receiver_port] = time
        results.append((record["pin"], time))
    return tables, results


def through_paths(log):
    """Worst path of every block output that an input reaches, as (input, output, slack)."""
    paths = []
    count = None
    for line in log.read_text().splitlines():
        fields = line.split()
        if not fields or not fields[0].startswith("@"):
            continue
        if fields[0] == "@through" and len(fields) == 4 and count is None:
            slack = number(fields[3])
            if slack is None:
                raise BudgetError(f"{log}: no slack on {fields[1]} -> {fields[2]}")
            paths.append((fields[1], fields[2], slack))
        elif fields[0] == "@end" and len(fields) == 2 and fields[1].isdigit() and count is None:
            count = int(fields[1])
        else:
            raise BudgetError(f"{log}: unparsed line: {line!r}")
    if count is None:
        raise BudgetError(f"{log}: cut short")
    if count != len(paths):
        raise BudgetError(f"{log}: {count} paths found, {len(paths)} listed")
    return paths


def read_table(path):
    """Seam inputs and outputs of a budget table, as port bit -> boundary time."""
    tables = {}
    kind = None
    for line in require(path).read_text().splitlines():
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        if kind is None and text.startswith("set rl_seam_") and text.endswith("{"):
            kind = text.split()[1]
            tables[kind] = {}
        elif kind is not None and text == "}":
            kind = None
        elif kind in ("rl_seam_inputs", "rl_seam_outputs") and text.startswith("{"):
            name, _, value = text[1:].partition("} ")
            tables[kind][name] = number(value)
        elif kind == "rl_seam_constants" and text.startswith("{") and text.endswith("}"):
            tables[kind][text[1:-1]] = None
        else:
            raise BudgetError(f"{path}: unparsed line: {line!r}")
    if set(tables) != {"rl_seam_inputs", "rl_seam_outputs", "rl_seam_constants"} or kind is not None:
        raise BudgetError(f"{path}: cut short")
    return tables["rl_seam_inputs"], tables["rl_seam_outputs"]


def synthesized_delays(path):
    """Max input and output delays of the ports in an SDC written by OpenSTA."""
    delays = {"input": {}, "output": {}}
    pattern = re.compile(r"set_(input|output)_delay (\S+) -clock \[get_clocks \{i_clk\}\] -max "
                         r"-add_delay \[get_ports \{(\S+)\}\]$")
    for line in require(path).read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            delays[match.group(1)][match.group(3)] = number(match.group(2))
    return delays["input"], delays["output"]


def stale_ports(table, sdc):
    """Ports of the table whose budget the synthesized SDC does not hold."""
    inputs, outputs = read_table(table)
    input_delays, output_delays = synthesized_delays(sdc)
    stale = [name for name, time in inputs.items()
             if input_delays.get(name) is None or abs(input_delays[name] - time) > 0.05]
    stale += [name for name, time in outputs.items()
              if output_delays.get(name) is None or abs(output_delays[name] - (PERIOD - time)) > 0.05]
    return stale


def check(sta, design, work, platform, variant, tables):
    """Fail when a path through the block does not fit between its budgets.

    The tables come from the unit, where synthesis may have found a block
    output independent of an input and left no path between them. The block
    synthesized alone may keep such a path, and its two seams then give it
    less than its delay, or even a negative time. Before placement no path
    from an input to an output may have negative slack.
    """
    table = tables / f"{design}.tcl"
    if table.exists():
        sdc = work.resolve() / "results" / platform / design / variant / "1_synth.sdc"
        stale = stale_ports(table, sdc)
        if stale:
            print(f"budgets: {sdc} lacks the budgets of {table} on {len(stale)} ports "
                  f"(for example {stale[0]}), synthesize the block again", file=sys.stderr)
            return 1
    log = run_sta(sta, work, design, platform, variant, CHECK_SCRIPT, "rl_through")
    paths = through_paths(log)
    failing = sorted((path for path in paths if path[2] < 0), key=lambda path: path[2])
    worst = min(paths, key=lambda path: path[2]) if paths else None
    if worst is None:
        print(f"{design}: no path from an input to an output")
    else:
        print(f"{design}: {len(paths)} outputs reached from an input, worst slack "
              f"{worst[2]:.1f} ps ({worst[0]} -> {worst[1]})")
    for source, sink, slack in failing[:10]:
        print(f"  {source} -> {sink}: {slack:.1f} ps")
    if failing:
        print(f"budgets: {design}: paths from an input to {len(failing)} of its outputs miss their "
              f"budgets before placement", file=sys.stderr)
        return 1
    return 0


def port_key(port):
    name, _, index = port.partition("[")
    return (name, int(index.rstrip("]")) if index else -1)


def write_table(path, table, design):
    lines = [
        f"# Generated by syn/budgets.py (make budgets) from the synthesis of {design} at RL_LAYOUT",
        "# Seam port bits and their boundary times in ps after the ideal edge, then",
        "# the inputs that another block ties to a constant",
    ]
    for kind in ("inputs", "outputs"):
        lines.append(f"set rl_seam_{kind} {{")
        for port in sorted(table[kind], key=port_key):
            lines.append(f"  {{{port}}} {table[kind][port]:.1f}")
        lines.append("}")
    lines.append("set rl_seam_constants {")
    for port in sorted(table["constants"], key=port_key):
        lines.append(f"  {{{port}}}")
    lines.append("}")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", nargs=3, action="append", default=[],
                        metavar=("DESIGN", "WORK", "BLOCKS"),
                        help="unit, ORFS WORK_HOME of its synthesis, and its blocks separated by spaces")
    parser.add_argument("--out", type=Path, help="folder of the budget tables")
    parser.add_argument("--check", nargs=2, action="append", default=[], metavar=("DESIGN", "WORK"),
                        help="block and ORFS WORK_HOME of its synthesis alone: check that the "
                             "synthesized SDC holds the block's table and that every path from an "
                             "input to an output fits its budgets")
    parser.add_argument("--tables", type=Path, default=Path(__file__).resolve().parent / "budgets",
                        help="folder of the budget tables that --check compares with")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--sta", default="sta", help="OpenSTA executable")
    args = parser.parse_args()

    if not os.environ.get("FLOW_HOME"):
        print("budgets: FLOW_HOME must name OpenROAD-flow-scripts' flow folder", file=sys.stderr)
        return 2
    if not args.unit and not args.check:
        parser.error("give --unit or --check")
    if args.unit and args.out is None:
        parser.error("--unit needs --out")
    status = 0
    for design, work in args.check:
        try:
            status |= check(args.sta, design, Path(work), args.platform, args.variant, args.tables)
        except (BudgetError, OSError) as error:
            print(f"budgets: {error}", file=sys.stderr)
            return 2
    if args.unit:
        args.out.mkdir(parents=True, exist_ok=True)
    for design, work, block_list in args.unit:
        blocks = block_list.split()
        notes = {key: [] for key in ("constant", "unloaded", "feedthrough", "top", "short")}
        try:
            log = run_sta(args.sta, Path(work), design, args.platform, args.variant, STA_SCRIPT,
                          "rl_budgets", blocks=" ".join(blocks), launch=LAUNCH, crossing=CROSSING)
            instances, outputs = parse(log, blocks)
            tables, seams = budgets(instances, outputs, notes)
        except (BudgetError, OSError) as error:
            print(f"budgets: {error}", file=sys.stderr)
            return 2
        for block, table in tables.items():
            write_table(args.out / f"{block}.tcl", table, design)

        times = [time for _, time in seams]
        print(f"{design}: {len(seams)} seam nets, "
              f"{sum(len(table['inputs']) for table in tables.values())} input bits, "
              f"least slack {notes['least']:.1f} ps, stretch {notes['stretch']:.3f}, "
              f"boundary {min(times):.1f} to {max(times):.1f} ps")
        for block in blocks:
            table = tables[block]
            print(f"  {block:<20} {len(table['inputs']):>5} inputs {len(table['outputs']):>5} outputs")
        for key, label in (("constant", "a constant driver"), ("unloaded", "no timed load"),
                           ("feedthrough", "a driver outside the block"),
                           ("top", "also a top-level output"),
                           ("short", "no slack left with the allowances")):
            if notes[key]:
                print(f"  {len(notes[key])} seam nets with {label}, for example {notes[key][0]}")
        if notes["short"]:
            print(f"budgets: {design} does not fit the cycle with the allowances", file=sys.stderr)
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
