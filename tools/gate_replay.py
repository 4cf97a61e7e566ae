import argparse
import re
import subprocess
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output)\s+logic\s*(\[[^\]]+\])?\s*(\w+)\s*,?\s*$", re.M)
CLOCK = "clk"
HALF_PERIOD_PS = 1250
# samples are taken just before each rising edge, once every write of the bench in that cycle
# has landed
SAMPLE_PS = 1150
SETTLE_PS = 50
MISMATCH_LINES = 40


def ports(bench):
    text = Path(bench).read_text()
    found = [(direction, width or "", name) for direction, width, name in PORT.findall(text)]
    if not found or CLOCK not in [name for _, _, name in found]:
        sys.exit(f"gate replay: no ports or no {CLOCK} found in {bench}")
    return found


def package_imports(bench):
    return re.findall(r"^\s*import\s+\w+::\*\s*;", Path(bench).read_text(), re.M)


def recorder(bench, port_list, record):
    module = Path(bench).stem
    imports = "\n".join(line.strip() for line in package_imports(bench))
    declarations = ",\n".join(f"    input logic {width} {name}".replace("  ", " ") for _, width, name in port_list)
    names = [name for _, _, name in port_list]
    lines = ["`timescale 1ps/1ps", f"module {module}_record", f"  {imports}", "(",
             declarations, ");", "", "  integer file;", "",
             f'  initial file = $fopen("{record}", "w");', "",
             f"  always @(negedge {CLOCK}) begin", f"    #{SAMPLE_PS};",
             '    $fwrite(file, "%0t", $time);']
    for name in names:
        lines.append(f'    $fwrite(file, " %b", {name});')
    lines += ['    $fwrite(file, "\\n");', "    $fflush(file);", "  end", "", "endmodule", "",
              f"bind {module} {module}_record u_record (.*);", ""]
    return "\n".join(lines)


def replayer(bench, port_list, record):
    module = Path(bench).stem
    imports = "\n".join(f"  {line.strip()}" for line in package_imports(bench))
    lines = ["`timescale 1ps/1ps", f"module {module}_replay;", imports, ""]
    for _, width, name in port_list:
        lines.append(f"  logic {width} {name};".replace("  ;", ";").replace("logic  ", "logic "))
    for direction, width, name in port_list:
        prefix = "expect" if direction == "output" else "next"
        lines.append(f"  logic {width} {prefix}_{name};".replace("logic  ", "logic "))
    lines += ["", "  integer file;", "  integer stamp;", "  integer lines;", "  integer reported;",
              "  integer unknown_bits;", "  integer differing_bits;", "  integer ports_failed;", "",
              f"  {module} u_bench (.*);", ""]

    # the bench's clock starts high at time 0, with the period of the bench's own clock
    lines += [f"  initial {CLOCK} = 1'b1;", f"  always #{HALF_PERIOD_PS} {CLOCK} = ~{CLOCK};", ""]

    lines += ["  task automatic note(string name, int unknown, int differing);",
              "    if (unknown == 0 && differing == 0) return;",
              "    ports_failed++;",
              "    unknown_bits += unknown;",
              "    differing_bits += differing;",
              f"    if (reported < {MISMATCH_LINES}) begin",
              '      $display("replay mismatch %0d %s unknown %0d differing %0d", stamp, name, unknown, differing);',
              "      reported++;", "    end", "  endtask", ""]

    lines += ["  task automatic read_line(output bit ok);", "    int count;", "    ok = 0;",
              '    if ($fscanf(file, "%d", stamp) != 1) return;']
    for direction, _, name in port_list:
        prefix = "expect" if direction == "output" else "next"
        lines.append(f'    if ($fscanf(file, " %b", {prefix}_{name}) != 1) return;')
    lines += ["    ok = 1;", "  endtask", ""]

    # the replay drives its own clock
    lines += ["  task automatic apply();"]
    lines += [f"    {name} = next_{name};" for direction, _, name in port_list
              if direction == "input" and name != CLOCK]
    lines += ["  endtask", ""]

    lines += ["  task automatic compare();", "    int unknown;", "    int differing;"]
    for direction, width, name in port_list:
        if direction != "output":
            continue
        index = "[bit_index]" if width else ""
        lines += ["    unknown = 0;", "    differing = 0;"]
        if width:
            lines.append(f"    for (int bit_index = 0; bit_index < $bits({name}); bit_index++)")
        lines += [f"      if (expect_{name}{index} === 1'b0 || expect_{name}{index} === 1'b1) begin",
                  f"        if ({name}{index} === 1'bx || {name}{index} === 1'bz) unknown++;",
                  f"        else if ({name}{index} !== expect_{name}{index}) differing++;",
                  "      end",
                  f'    note("{name}", unknown, differing);']
    lines += ["  endtask", ""]

    lines += ["  initial begin", "    bit ok;", "    lines = 0;", "    reported = 0;", "    unknown_bits = 0;",
              "    differing_bits = 0;", "    ports_failed = 0;",
              f'    file = $fopen("{record}", "r");',
              '    if (file == 0) begin', '      $display("replay no record");', "      $finish;", "    end",
              "    read_line(ok);",
              '    if (!ok) begin', '      $display("replay empty record");', "      $finish;", "    end",
              "    apply();",
              "    forever begin",
              f"      if (stamp < $time || (stamp - {HALF_PERIOD_PS + SAMPLE_PS}) % {2 * HALF_PERIOD_PS} != 0) begin",
              '        $display("replay out of step at %0d, the record says %0d", $time, stamp);',
              "        $finish;", "      end",
              "      #(stamp - $time);",
              "      apply();",
              f"      #{SETTLE_PS};",
              "      compare();",
              "      lines++;",
              "      read_line(ok);",
              "      if (!ok) break;",
              "    end",
              '    $display("replay done lines %0d ports_failed %0d unknown_bits %0d differing_bits %0d",',
              "             lines, ports_failed, unknown_bits, differing_bits);",
              "    $finish;", "  end", "", "endmodule", ""]
    return "\n".join(lines)


def run_replay(arguments):
    out = Path(arguments.out)
    port_list = ports(arguments.bench)
    module = Path(arguments.bench).stem
    record = Path(arguments.record)
    if not record.is_file() or record.stat().st_size == 0:
        print(f"gate replay: the record {record} is missing or empty")
        return 1
    source = out / f"{module}_replay.sv"
    source.write_text(replayer(arguments.bench, port_list, record.resolve()))
    command = [arguments.simulator, "sim", "-f", arguments.files, arguments.bench, str(source),
               "--top", f"{module}_replay", "--timescale", "1ns/1ps", "--cache", str(out / "cache"),
               "--build-threads", str(arguments.threads)]
    with open(out / "replay.log", "w") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    text = (out / "replay.log").read_text()
    done = re.search(r"^replay done lines (\d+) ports_failed (\d+) unknown_bits (\d+) differing_bits (\d+)", text,
                     re.M)
    expected = sum(1 for _ in open(record))
    if not done:
        print(f"gate replay: the run did not finish (exit {result.returncode}, log {out / 'replay.log'})")
        return 1
    lines, failed, unknown, differing = (int(value) for value in done.groups())
    mismatched = sorted({name for name in re.findall(r"^replay mismatch \d+ (\w+) ", text, re.M)})
    errors = len(re.findall(r"^ERROR", text, re.M))
    print(f"gate replay: {lines} of {expected} samples compared, {failed} port samples differ "
          f"({unknown} bits unknown, {differing} bits of the other value){': ' if mismatched else ''}"
          f"{' '.join(mismatched)}; simulator exit {result.returncode}, {errors} error lines")
    return 0 if result.returncode == 0 and errors == 0 and lines == expected and failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    record = commands.add_parser("recorder")
    record.add_argument("--bench", required=True)
    record.add_argument("--record", required=True)
    record.add_argument("--out", required=True)
    replay = commands.add_parser("replay")
    replay.add_argument("--bench", required=True)
    replay.add_argument("--record", required=True)
    replay.add_argument("--files", required=True)
    replay.add_argument("--out", required=True)
    replay.add_argument("--simulator", default="poppy")
    replay.add_argument("--threads", type=int, default=2)
    arguments = parser.parse_args()

    Path(arguments.out).mkdir(parents=True, exist_ok=True)
    if arguments.command == "recorder":
        port_list = ports(arguments.bench)
        path = Path(arguments.out) / f"{Path(arguments.bench).stem}_record.sv"
        path.write_text(recorder(arguments.bench, port_list, Path(arguments.record).resolve()))
        print(f"gate replay: recorder of {len(port_list)} ports in {path}")
        return 0
    return run_replay(arguments)


if __name__ == "__main__":
    sys.exit(main())
