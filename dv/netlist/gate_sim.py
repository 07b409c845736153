"""Gate-level runs of a unit netlist from the layout build"""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
STDCELL = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"
LIBERTY = FLOW_HOME / "platforms" / "asap7" / "lib" / "NLDM"

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\?\S+?)\s*;", re.M)
RESET_CYCLES = 6
CHECKED_CYCLES = 16


def log(message):
    print(f"gate_sim: {message}", flush=True)


def ports(netlist, top):
    """Direction and width of every port of the netlist's top module."""
    if not netlist.is_file():
        sys.exit(f"gate_sim: missing netlist {netlist}")
    text = netlist.read_text()
    start = re.search(rf"^module\s+{top}\s*\(", text, re.M)
    if not start:
        sys.exit(f"gate_sim: no module {top} in {netlist}")
    end = text.index("endmodule", start.end())
    found = []
    for direction, msb, lsb, name in PORT.findall(text[start.end():end]):
        width = int(msb) - int(lsb) + 1 if msb else 1
        found.append((direction, name, width))
    if not found:
        sys.exit(f"gate_sim: no ports found on {top}")
    return found


def cell_models():
    models = sorted(STDCELL.glob("*RVT*.v")) + [STDCELL / "empty.v"]
    missing = [str(path) for path in models if not path.is_file()]
    if missing or len(models) < 2:
        sys.exit(f"gate_sim: cell models missing in {STDCELL}: {missing}")
    return models


def xreset_bench(top, port_list):
    """Testbench that starts from X, resets with X inputs, then idles the inputs."""
    inputs = [(name, width) for direction, name, width in port_list
              if direction == "input" and name not in ("clk", "rst_n")]
    outputs = [(name, width) for direction, name, width in port_list if direction == "output"]
    controls = [name for name, width in outputs if width == 1]
    if not controls:
        sys.exit(f"gate_sim: {top} has no single-bit outputs to check")
    lines = ["`timescale 1ns/1ps", "module anf_gate_xreset;", "  reg clk = 1'b0;", "  reg rst_n;"]
    for name, width in inputs:
        lines.append(f"  reg [{width - 1}:0] {name};")
    for name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    lines.append("  integer unknown = 0;")
    lines.append("  integer cycle;")
    connections = ",\n".join(f"    .{name}({name})" for _, name, _ in port_list)
    lines += [f"  {top} u_dut (", connections, "  );", "", "  always #0.8335 clk = ~clk;", ""]
    lines.append("  task check_controls(input [8*16-1:0] phase);")
    lines.append("    begin")
    for name in controls:
        lines.append(f"      if ({name} !== 1'b0 && {name} !== 1'b1) begin")
        lines.append(f"        $display(\"gate_sim: %0s cycle %0d {name} unknown\", phase, cycle);")
        lines.append("        unknown = unknown + 1;")
        lines.append("      end")
    lines += ["    end", "  endtask", ""]
    lines += ["  initial begin", "    cycle = 0;", "    rst_n = 1'bx;",
              "    repeat (2) @(posedge clk);",
              "    rst_n = 1'b0;",
              f"    repeat ({RESET_CYCLES}) @(posedge clk);"]
    for name, width in inputs:
        lines.append(f"    {name} = {width}'d0;")
    lines += ["    repeat (2) @(posedge clk);", "    #0.1 check_controls(\"reset\");",
              "    @(negedge clk) rst_n = 1'b1;",
              f"    for (cycle = 1; cycle <= {CHECKED_CYCLES}; cycle = cycle + 1) begin",
              "      @(posedge clk);", "      #0.1 check_controls(\"run\");", "    end",
              f"    $display(\"gate_sim: {len(controls)} control outputs, %0d unknown samples\", unknown);",
              "    if (unknown == 0) $display(\"gate_sim: PASS\");",
              "    else $display(\"gate_sim: FAIL\");",
              "    $finish;", "  end", "endmodule", ""]
    return "\n".join(lines), controls


def xreset(args):
    netlist = Path(args.netlist).resolve()
    work = Path(args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)
    port_list = ports(netlist, args.top)
    bench, controls = xreset_bench(args.top, port_list)
    bench_file = work / "anf_gate_xreset.v"
    bench_file.write_text(bench)
    log(f"{args.top} from {netlist}, checking {' '.join(controls)}")

    # Compile the netlist with the platform's cell models
    image = work / "xreset.vvp"
    command = ["iverilog", "-g2012", "-o", str(image), "-s", "anf_gate_xreset", str(bench_file),
               str(netlist)] + [str(path) for path in cell_models()]
    log("compiling with iverilog")
    compiled = subprocess.run(command, capture_output=True, text=True)
    if compiled.returncode != 0:
        print(compiled.stdout + compiled.stderr)
        sys.exit("gate_sim: iverilog failed")

    # Run and read the verdict
    log("running vvp")
    result = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True)
    output = result.stdout + result.stderr
    (work / "xreset.log").write_text(output)
    for line in output.splitlines():
        if line.startswith("gate_sim:"):
            print(line, flush=True)
    if result.returncode != 0 or "gate_sim: PASS" not in output:
        sys.exit(f"gate_sim: X reset check failed, see {work / 'xreset.log'}")


def gate_model(netlist, top, module, out):
    """Rewrite the netlist with cell functions from the platform's Liberty, for Verilator."""
    libraries = sorted(LIBERTY.glob("asap7sc7p5t_*_RVT_TT_nldm_2*.lib*"))
    if len(libraries) < 5:
        sys.exit(f"gate_sim: Liberty files missing in {LIBERTY}")
    script = "".join(f"read_liberty -overwrite -ignore_miss_func {path}; " for path in libraries)
    script += (f"read_verilog {netlist}; hierarchy -top {top}; flatten; "
               f"rename {top} {module}; opt_clean; write_verilog -noattr {out}")
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0 or not out.is_file():
        print(result.stdout + result.stderr)
        sys.exit("gate_sim: yosys could not rewrite the netlist")


def channel_wrapper(rtl_text, gate_module):
    """anf_chan that runs channel 0 on gates and every other channel on the RTL."""
    header_end = re.search(r"^\);\s*$", rtl_text, re.M)
    header = rtl_text[rtl_text.index("module anf_chan"):header_end.end()]
    names = re.findall(r"^\s*(?:input|output)\s+.*?(\w+)\s*,?\s*$", header, re.M)
    gate_ports = ",\n".join(f"        .{name}({name})" for name in names)
    rtl_ports = ",\n".join(f"        .{name}({name})" for name in names)
    return "\n".join([
        "// Channel 0 on the synthesized netlist", "",
        header, "",
        "  if (CFG != ANF_CFG_CI) begin : g_size",
        "    $error(\"the channel netlist is synthesized at the CI size\");",
        "  end", "",
        "  if (CHANNEL == 0) begin : g_gates",
        f"    {gate_module} u_gates (", gate_ports, "    );",
        "  end else begin : g_rtl",
        "    anf_chan_rtl #(", "        .CFG(CFG),", "        .CHANNEL(CHANNEL)",
        "    ) u_rtl (", rtl_ports, "    );",
        "  end", "", "endmodule", ""])


def rw_basic(args):
    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    sys.path.insert(0, str(ROOT))
    import anf_sim
    from cocotb_tools.check_results import get_results

    netlist = Path(args.netlist).resolve()
    if not netlist.is_file():
        sys.exit(f"gate_sim: missing netlist {netlist}")
    work = Path(args.build).resolve()
    work.mkdir(parents=True, exist_ok=True)

    # Build channel 0 from the netlist, keep the RTL of anf_chan for the rest
    log(f"channel 0 from {netlist}")
    gates = work / "anf_chan_gates.v"
    gate_model(netlist, "anf_chan", "anf_chan_gates", gates)
    rtl_file = ROOT / "rtl" / "anf_chan.sv"
    rtl_text = rtl_file.read_text()
    renamed = work / "anf_chan_rtl.sv"
    renamed.write_text(re.sub(r"^module anf_chan\b", "module anf_chan_rtl", rtl_text, count=1, flags=re.M))
    wrapper = work / "anf_chan_wrap.sv"
    wrapper.write_text(channel_wrapper(rtl_text, "anf_chan_gates"))
    sources = [path for path in anf_sim.rtl_sources() if path.name != rtl_file.name]
    sources += [gates, renamed, wrapper]

    # Run the top-level test on the shared testbench
    log("building the top with Verilator")
    anf_sim.BUILD_ROOT = work
    runner, build_dir = anf_sim.build("anf_tb", sources + anf_sim.testbench_sources(), "gate_top")
    log(f"running {args.test}")
    results = anf_sim.run(runner, build_dir, "anf_tb", "top_tests", args.test)
    total, failed = get_results(results)
    log(f"{args.test}: {total - failed} of {total} passed")
    if total != 1 or failed:
        sys.exit(f"gate_sim: {args.test} failed on the channel netlist")


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    check = commands.add_parser("xreset")
    check.add_argument("--netlist", required=True)
    check.add_argument("--top", required=True)
    check.add_argument("--build", required=True)
    check.set_defaults(run=xreset)
    top = commands.add_parser("rw")
    top.add_argument("--netlist", required=True)
    top.add_argument("--build", required=True)
    top.add_argument("--test", default="test_rw_basic")
    top.set_defaults(run=rw_basic)
    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()
