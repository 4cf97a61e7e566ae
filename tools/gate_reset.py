import argparse
import re
import subprocess
import sys
from pathlib import Path

# handshakes, interrupts and strobes; payloads that such a signal qualifies may stay unknown
CONTROL_NAMES = re.compile(r"valid|ready|irq|busy|gnt")
CONTROL_STROBES = re.compile(r"_(done|req|start|en|we|re)$")
RESET_CYCLES = 16
IDLE_CYCLES = 8


def ports(netlist, top):
    match = re.search(rf"^module {re.escape(top)}\s*\((.*?)\);(.*?)^endmodule", netlist, re.M | re.S)
    if not match:
        sys.exit(f"gate reset: the netlist has no module {top}")
    found = []
    for direction, bits, name in re.findall(r"^\s*(input|output)\s*(\[\d+:\d+\])?\s*(\w+)\s*;", match.group(2), re.M):
        width = 1
        if bits:
            high, low = (int(value) for value in bits[1:-1].split(":"))
            width = abs(high - low) + 1
        found.append((direction, width, name))
    if not found:
        sys.exit(f"gate reset: no ports found on {top}")
    return found


def control(width, name):
    return bool(CONTROL_NAMES.search(name)) or (width == 1 and bool(CONTROL_STROBES.search(name)))


def testbench(top, port_list, clock, reset):
    lines = ["`timescale 1ns/1ps", "module tb_reset;"]
    for direction, width, name in port_list:
        lines.append(f"  logic [{width - 1}:0] {name};")
    lines += ["", f"  {top} u_dut ("]
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in port_list))
    lines += ["  );", "", f"  initial {clock} = 0;", f"  always #1 {clock} = ~{clock};", ""]

    checks = []
    for direction, width, name in port_list:
        if direction == "output":
            kind = "control" if control(width, name) else "data"
            checks.append(f'    if ($isunknown({name})) $display("unknown {kind} %0d {name}", cycle);')
    lines += ["  task automatic check(int cycle);"] + checks + ["  endtask", ""]

    lines += ["  initial begin"]
    for direction, width, name in port_list:
        if direction == "input" and name not in (clock, reset):
            lines.append(f"    {name} = '0;")
    lines += [f"    {reset} = 0;", f"    repeat ({RESET_CYCLES}) @(posedge {clock});", "    #0.5 check(0);",
              f"    @(negedge {clock}) {reset} = 1;"]
    lines += [f"    for (int cycle = 1; cycle <= {IDLE_CYCLES}; cycle++) begin", f"      @(posedge {clock});",
              "      #0.5 check(cycle);", "    end", '    $display("reset check done");', "    $finish;",
              "  end", "", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--reset", default="i_rst_n")
    parser.add_argument("--simulator", default="poppy")
    parser.add_argument("sources", nargs="+")
    arguments = parser.parse_args()

    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    port_list = ports(Path(arguments.netlist).read_text(), arguments.top)
    names = {name for _, _, name in port_list}
    for name in (arguments.clock, arguments.reset):
        if name not in names:
            sys.exit(f"gate reset: {arguments.top} has no port {name}")
    (out / "tb_reset.sv").write_text(testbench(arguments.top, port_list, arguments.clock, arguments.reset))

    # the cell models' timing paths and checks are left out, so registers start and stay at x until set
    command = [arguments.simulator, "sim", "-nospecify", "--timescale", "1ns/1ps", "--top", "tb_reset",
               "--cache", str(out / "cache"), *arguments.sources, arguments.netlist, str(out / "tb_reset.sv")]
    with open(out / "sim.log", "w") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    text = (out / "sim.log").read_text()
    if result.returncode != 0 or "reset check done" not in text:
        print(f"gate reset: {arguments.top}: the simulation did not finish (exit {result.returncode}, "
              f"log {out / 'sim.log'})")
        return 1

    unknown = re.findall(r"^unknown (control|data) (\d+) (\w+)", text, re.M)
    control_names = sorted({name for kind, _, name in unknown if kind == "control"})
    data_names = sorted({name for kind, _, name in unknown if kind == "data"})
    outputs = [name for direction, _, name in port_list if direction == "output"]
    controls = [name for direction, width, name in port_list if direction == "output" and control(width, name)]
    with open(out / "result.txt", "w") as result_file:
        result_file.write(f"top {arguments.top}\noutputs {len(outputs)}\ncontrol_outputs {len(controls)}\n")
        result_file.write(f"unknown_control {len(control_names)} {' '.join(control_names)}\n")
        result_file.write(f"unknown_data {len(data_names)} {' '.join(data_names)}\n")
    print(f"gate reset: {arguments.top}: {len(controls)} of {len(outputs)} outputs are control outputs; "
          f"unknown after reset: {len(control_names)} control ({' '.join(control_names) or 'none'}), "
          f"{len(data_names)} data ({' '.join(data_names[:6]) or 'none'}{' ...' if len(data_names) > 6 else ''})")
    return 1 if control_names else 0


if __name__ == "__main__":
    sys.exit(main())
