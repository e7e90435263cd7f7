#!/usr/bin/env python3
"""Netlist checks of tile 0 and bank 0: reset from unknown state in Icarus, and one top-level
test in Verilator with both netlists in place of their RTL."""

import argparse
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "cocotb"))

import run_tests  # noqa: E402
from cocotb_tools.runner import Verilator  # noqa: E402

PREFIX = "nl_"
CELL_PATTERNS = ("*RVT*.v", "empty.v")
MACRO_MODELS = HERE / "rl_macro_models.v"
# For Verilator, Yosys maps the combinational cells to logic from their Liberty functions and
# the flops to these models. A netlist with any other sequential cell fails the mapping.
FLOP_MODELS = HERE / "rl_asap7_flops.v"
LIBERTY_PATTERNS = ("asap7sc7p5t_AO_RVT_TT_*.lib*", "asap7sc7p5t_INVBUF_RVT_TT_*.lib*",
                    "asap7sc7p5t_OA_RVT_TT_*.lib*", "asap7sc7p5t_SIMPLE_RVT_TT_*.lib*")

# Cover modules whose binds reach into rl_l1 by instance path are left out, because in this
# build every tile is the pick module, which has none of those instances. They hold only cover
# points, which make coverage counts, not checks.
COVER_LEFT_OUT = ("dv/tb/rl_cover_tile.sv", "dv/tb/rl_cover_top.sv")

# Each netlist replaces the instance whose index parameter is 0, the value it was synthesized with
DESIGNS = {
    "rl_l1": {"source": "rtl/l1/rl_l1.sv", "index": "CU"},
    "rl_l2_bank": {"source": "rtl/l2/rl_l2_bank.sv", "index": "BANK"},
}

# Control outputs that must be known once reset has been applied
CONTROL = {
    "rl_l1": ["o_cu_req_ready", "o_cu_rsp_valid", "o_xreq_valid", "o_xrsp_ready", "o_sys_acq_req",
              "o_release_valid", "o_err_valid"],
    "rl_l2_bank": ["o_init_done", "o_req_ready", "o_rsp_room", "o_rsp_valid", "o_atomic_done", "o_ar_valid",
                   "o_r_ready", "o_aw_valid", "o_w_valid", "o_b_ready", "o_err_valid", "o_window_busy",
                   "o_sweep_active", "o_sweep_done", "o_gen_held", "o_host_ar_valid", "o_host_r_ready",
                   "o_host_aw_valid", "o_host_w_valid", "o_host_b_ready", "o_wt_err_valid"],
}

# Reset-check timing: cycles in reset, then cycles checked after it (the bank's tag clear takes 64)
RESET_CYCLES = 8
CHECK_CYCLES = 200
INIT_DONE_AFTER = 66

CELL_WARNINGS = ["-Wno-SPECIFYIGN", "-Wno-TIMESCALEMOD", "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN"]

MODULE_LINE = re.compile(r"^(\s*)(module\s+)?(\\\S+|[A-Za-z_][\w$]*)(?=[\s(])")
PORT_LINE = re.compile(r"^\s*(input|output)\s+(?:wire\s+|reg\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")


def fail(message):
    print(f"netlist: {message}")
    print("0 passed, 1 failed")
    sys.exit(1)


# Netlist preparation


def prefix_netlist(source, target, top):
    """Copy a netlist with PREFIX before every module it defines, so that its modules never
    meet the RTL modules of the same name. Returns the top module's ports as (direction,
    name, width)."""
    text = source.read_text()
    defined = set()
    for line in text.splitlines():
        match = re.match(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)", line)
        if match:
            defined.add(match.group(1).lstrip("\\"))
    if top not in defined:
        fail(f"{source} defines no module {top}")

    lines = []
    ports = []
    in_top = False
    for line in text.splitlines():
        match = MODULE_LINE.match(line)
        if match and match.group(3).lstrip("\\") in defined:
            name = match.group(3)
            escaped = name.startswith("\\")
            renamed = ("\\" if escaped else "") + PREFIX + name.lstrip("\\")
            line = match.group(1) + (match.group(2) or "") + renamed + line[match.end():]
            if match.group(2):
                in_top = name.lstrip("\\") == top
        elif in_top:
            port = PORT_LINE.match(line)
            if port:
                width = int(port.group(2)) - int(port.group(3)) + 1 if port.group(2) else 1
                ports.append((port.group(1), port.group(4), width))
        if line.strip() == "endmodule":
            in_top = False
        lines.append(line)
    target.write_text("\n".join(lines) + "\n")
    return ports


def rtl_header(design):
    """Parameter text, parameter defaults and port names of an RTL module, from its header."""
    text = (ROOT / DESIGNS[design]["source"]).read_text()
    match = re.search(rf"^module\s+{design}\b(.*?)^\);", text, re.S | re.M)
    if not match:
        fail(f"no header of {design}")
    header = match.group(1)
    parameters = dict(re.findall(r"parameter\s+(?:int\s+unsigned\s+|int\s+|logic\s+)?(\w+)\s*=\s*([^,\n)]+)",
                                 header))
    ports = re.findall(r"\b(?:input|output)\b[^,\n]*?(\w+)\s*(?:,|\n|$)", header)
    return text, header, parameters, ports


def rtl_copy(design, target):
    """The RTL module under the name <design>_rtl."""
    text = (ROOT / DESIGNS[design]["source"]).read_text()
    renamed, count = re.subn(rf"^module\s+{design}\b", f"module {design}_rtl", text, flags=re.M)
    if count != 1:
        fail(f"cannot rename module {design}")
    target.write_text(renamed)


def pick_module(design, target, netlist_ports):
    """A module with the RTL module's name and header that instantiates the netlist where the
    index parameter is 0 and the renamed RTL elsewhere."""
    _, header, parameters, ports = rtl_header(design)
    index = DESIGNS[design]["index"]
    if index not in parameters:
        fail(f"{design} has no parameter {index}")
    names = {name for _, name, _ in netlist_ports}
    missing = [port for port in ports if port not in names]
    if missing:
        fail(f"netlist of {design} lacks ports {missing}")

    def connections(indent):
        return ",\n".join(f"{indent}.{port}({port})" for port in ports)

    checks = "".join(
        f"  if ({name} != {value.strip()}) begin : g_{name.lower()}\n"
        f"    $error(\"the {design} netlist was built with {name} = {value.strip()}\");\n"
        f"  end\n"
        for name, value in parameters.items() if name != index)
    overrides = ", ".join(f".{name}({name})" for name in parameters)
    body = (f"module {design}{header});\n\n"
            f"{checks}"
            f"  if ({index} == 0) begin : g_netlist\n"
            f"    {PREFIX}{design} u_netlist (\n{connections('      ')}\n    );\n"
            f"  end else begin : g_rtl\n"
            f"    {design}_rtl #({overrides}) u_rtl (\n{connections('      ')}\n    );\n"
            f"  end\n\nendmodule\n")
    target.write_text(body)


# Reset from unknown state in Icarus


def reset_harness(design, ports, target):
    control = CONTROL[design]
    widths = {name: width for _, name, width in ports}
    missing = [name for name in control if name not in widths]
    if missing:
        fail(f"netlist of {design} lacks control outputs {missing}")
    declarations = []
    connections = []
    drive_reset = []
    drive_run = []
    for direction, name, width in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        connections.append(f"      .{name}({name})")
        if direction == "output":
            declarations.append(f"  wire {vector}{name};")
            continue
        if name in ("i_clk", "i_rst_n"):
            continue
        declarations.append(f"  reg {vector}{name};")
        drive_reset.append(f"    {name} = {{{width}{{1'b0}}}};")
        if name.endswith("_ready"):
            drive_run.append(f"    {name} = {{{width}{{1'b1}}}};")
    checks = "\n".join(
        f"      if (^{name} === 1'bx) begin\n"
        f"        $display(\"X on {name} = %b, %0s cycle %0d\", {name}, phase, cycle);\n"
        f"        faults = faults + 1;\n"
        f"      end" for name in control)
    init_done = "      if (cycle == INIT_DONE_AFTER) i_init_done = 1'b1;\n" if "i_init_done" in widths else ""
    unknown_count = "\n".join(f"    if (^{name} === 1'bx) unknown = unknown + 1;" for name in control)
    text = f"""`timescale 1ns / 1ps
module tb_reset_x;
  localparam integer RESET_CYCLES = {RESET_CYCLES};
  localparam integer CHECK_CYCLES = {CHECK_CYCLES};
  localparam integer INIT_DONE_AFTER = {INIT_DONE_AFTER};

  reg i_clk = 1'b0;
  reg i_rst_n = 1'b0;
{chr(10).join(declarations)}
  integer cycle;
  integer faults = 0;
  integer unknown = 0;
  reg [8*8-1:0] phase;

  {PREFIX}{design} u_dut (
{",".join(chr(10) + line for line in connections).lstrip(chr(10))}
  );

  always #1.5625 i_clk = ~i_clk;

  initial begin
{chr(10).join(drive_reset)}
    phase = "reset";
    // Unknown before the first edge shows that the state starts from X
    #0.5;
{unknown_count}
    $display("UNKNOWN_AT_START %0d of {len(control)}", unknown);
    // The first edge loads the reset values, so checks start at the second
    @(posedge i_clk);
    for (cycle = 1; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge i_clk);
      #0.5;
{checks}
    end
    #0.5 i_rst_n = 1'b1;
{chr(10).join(drive_run)}
    phase = "after";
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(posedge i_clk);
      #0.5;
{init_done}{checks}
    end
    if (faults == 0) $display("RESET_X_PASS {design}");
    else $display("RESET_X_FAIL {design} %0d unknown control samples", faults);
    $finish;
  end
endmodule
"""
    target.write_text(text)


def reset_check(design, netlist, ports, cells, folder):
    harness = folder / f"tb_reset_x_{design}.v"
    reset_harness(design, ports, harness)
    image = folder / f"reset_x_{design}.vvp"
    log = folder / f"reset_x_{design}.log"
    compile_command = ["iverilog", "-g2012", "-o", str(image), "-s", "tb_reset_x", str(harness), str(netlist),
                       str(MACRO_MODELS)] + [str(path) for path in cells]
    with open(log, "w") as handle:
        built = subprocess.run(compile_command, stdout=handle, stderr=subprocess.STDOUT, check=False)
        if built.returncode != 0:
            return False, f"Icarus could not build the {design} harness (see {log})"
        handle.flush()
        ran = subprocess.run(["vvp", "-n", str(image)], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             text=True, check=False)
        handle.write(ran.stdout)
    output = ran.stdout
    for line in output.splitlines():
        if line.startswith("X on"):
            print(f"  {design}: {line}")
    start = re.search(r"UNKNOWN_AT_START (\d+) of (\d+)", output)
    if not start:
        return False, f"the {design} harness did not report its start state (see {log})"
    print(f"  {design}: {start.group(1)} of {start.group(2)} control outputs unknown before reset")
    if int(start.group(1)) == 0:
        return False, f"no control output of {design} was unknown before reset, so the state did not start from X"
    if f"RESET_X_PASS {design}" in output:
        return True, ""
    if f"RESET_X_FAIL {design}" in output:
        return False, next(line for line in output.splitlines() if line.startswith("RESET_X_FAIL"))
    return False, f"the {design} harness ended without a verdict (see {log})"


# Top-level test in Verilator


def map_cells(design, netlist, liberty, folder):
    """The netlist with every cell replaced by its logic, for Verilator, which takes hours to
    elaborate hundreds of thousands of cell instances. The netlist's own modules stay."""
    target = folder / f"{design}_gates.v"
    script = folder / f"{design}_gates.ys"
    log = folder / f"{design}_gates.log"
    lines = [f"read_liberty -ignore_miss_func {path}" for path in liberty]
    lines += [f"read_verilog {FLOP_MODELS}", f"read_verilog -lib {MACRO_MODELS}", f"read_verilog {netlist}",
              f"hierarchy -check -top {PREFIX}{design}", "proc", "flatten", "opt_clean",
              f"write_verilog -noattr {target}"]
    script.write_text("\n".join(lines) + "\n")
    done = subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(script)], stdout=subprocess.DEVNULL,
                          stderr=subprocess.STDOUT, check=False)
    if done.returncode != 0 or not target.exists():
        fail(f"Yosys could not map the cells of the {design} netlist (see {log})")
    return target


def top_sources(folder, netlists):
    replaced = {ROOT / DESIGNS[design]["source"] for design in DESIGNS}
    rtl = [path for path in run_tests.read_file_list(ROOT / "rtl" / "rl.f") if path not in replaced]
    if len(rtl) != len(run_tests.read_file_list(ROOT / "rtl" / "rl.f")) - len(replaced):
        fail("the file list does not name every replaced RTL file")
    top = rtl.pop()
    ours = []
    for design in DESIGNS:
        ours += [folder / f"{design}_rtl.sv", folder / f"{design}_pick.sv", netlists[design]]
    tb = run_tests.read_file_list(ROOT / "dv" / "rtl_tb.f")
    missing = [name for name in COVER_LEFT_OUT if ROOT / name not in tb]
    if missing:
        fail(f"the testbench file list does not name {missing}")
    tb = [path for path in tb if path not in {ROOT / name for name in COVER_LEFT_OUT}]
    return [MACRO_MODELS] + rtl + ours + [top] + tb


class TestbenchPublic(Verilator):
    """Verilator runner that makes only the testbench wrapper's signals public, because the
    stock --public-flat-rw keeps every netlist net as it is. The C++ is compiled without
    optimization, which took about a fifth of the time on the netlists' large functions."""

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [word for word in commands[0] if word != "--public-flat-rw"]
        commands[1] = commands[1] + ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]
        return commands


def build_top(build_dir, sources, jobs):
    run_tests.cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = jobs
    runner = TestbenchPublic()
    public = build_dir / "public.vlt"
    public.write_text(f'`verilator_config\npublic_flat_rw -module "{run_tests.TOPLEVEL}" -var "*"\n')
    vlt = ROOT / "lint" / "verilator.vlt"
    log = build_dir / "build.log"
    try:
        runner.build(
            sources=[str(path) for path in sources],
            hdl_toplevel=run_tests.TOPLEVEL,
            build_args=run_tests.BUILD_ARGS + CELL_WARNINGS + [str(vlt), str(public)],
            build_dir=build_dir / "verilator",
            timescale=("1ns", "1ps"),
            log_file=log,
        )
    except (RuntimeError, SystemExit, subprocess.CalledProcessError, OSError, ValueError) as error:
        print(f"  Verilator build failed: {error}")
        if log.exists():
            print("\n".join(log.read_text().splitlines()[-30:]))
        return False
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--l1", required=True, help="rl_l1 netlist from make synth")
    parser.add_argument("--bank", required=True, help="rl_l2_bank netlist from make synth")
    parser.add_argument("--cells", required=True, help="folder of the ASAP7 standard cell Verilog")
    parser.add_argument("--liberty", required=True, help="folder of the ASAP7 Liberty files")
    parser.add_argument("--build", required=True, help="build folder")
    parser.add_argument("--test", nargs="+", default=["test_l1_hit_miss"], help="top-level tests to run")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--skip-top", action="store_true", help="run the reset checks only")
    args = parser.parse_args()

    build_dir = Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    given = {"rl_l1": Path(args.l1), "rl_l2_bank": Path(args.bank)}
    for design, path in given.items():
        if not path.is_file():
            fail(f"no {design} netlist at {path}; run make synth SYN_DESIGN={design} first")
    cells = []
    for pattern in CELL_PATTERNS:
        found = sorted(Path(args.cells).glob(pattern))
        if not found:
            fail(f"no standard cell models {pattern} in {args.cells}")
        cells += found

    liberty = []
    for pattern in LIBERTY_PATTERNS:
        found = sorted(Path(args.liberty).glob(pattern))
        if len(found) != 1:
            fail(f"expected one Liberty file {pattern} in {args.liberty}, found {len(found)}")
        liberty += found

    netlists = {}
    ports = {}
    for design, path in given.items():
        netlists[design] = build_dir / f"{design}_netlist.v"
        ports[design] = prefix_netlist(path, netlists[design], design)
        rtl_copy(design, build_dir / f"{design}_rtl.sv")
        pick_module(design, build_dir / f"{design}_pick.sv", ports[design])

    # The reset checks run beside the Verilator build
    results = []
    pool = ThreadPoolExecutor(max_workers=1)
    resets = pool.submit(lambda: [(design, *reset_check(design, netlists[design], ports[design], cells, build_dir))
                                  for design in DESIGNS])

    if not args.skip_top:
        modules = run_tests.all_tests()
        unknown = [name for name in args.test if name not in modules]
        if unknown:
            fail(f"unknown tests {unknown}")
        gates = {design: map_cells(design, netlists[design], liberty, build_dir) for design in DESIGNS}
        if build_top(build_dir, top_sources(build_dir, gates), max(1, args.jobs)):
            for name in args.test:
                ok, _, _, seconds, reason = run_tests.run_one(build_dir, modules[name], name)
                print(f"{'PASS' if ok else 'FAIL'} {name} with the rl_l1 and rl_l2_bank netlists {seconds:.0f} s"
                      f"{' (' + reason + ')' if reason else ''}", flush=True)
                results.append(ok)
        else:
            print(f"FAIL {' '.join(args.test)} with the rl_l1 and rl_l2_bank netlists (no build)")
            results += [False] * len(args.test)

    for design, ok, reason in resets.result():
        print(f"{'PASS' if ok else 'FAIL'} reset from X, {design} netlist{': ' + reason if reason else ''}",
              flush=True)
        results.append(ok)
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
