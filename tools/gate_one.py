import argparse
import re
import sys
from pathlib import Path


def rename_module(netlist, old, new):
    pattern = re.compile(rf"^module {re.escape(old)}\s*\(", re.M)
    found = pattern.findall(netlist)
    if len(found) != 1:
        sys.exit(f"gate one: {len(found)} modules named {old} in the netlist, expected one")
    return pattern.sub(f"module {new}(", netlist)


def instance_span(text, module, instance):
    start = re.search(rf"^(\s*){re.escape(module)}\s*#\s*\(", text, re.M)
    if not start:
        sys.exit(f"gate one: no instance of {module} with parameters in the top")
    end = text.find(");", text.index(f") {instance} (", start.start()))
    if end < 0:
        sys.exit(f"gate one: the instance {instance} of {module} has no end")
    return start.start(), end + 2, start.group(1)


def bind_first(text, module, gates, instance, genvar):
    begin, end, indent = instance_span(text, module, instance)
    block = text[begin:end]
    connections = block[block.index(f") {instance} (") + 2:]
    if len(re.findall(rf"^\s*{re.escape(module)}\s*#", text, re.M)) != 1:
        sys.exit(f"gate one: the top holds more than one instance of {module}")

    # the gates take instance 0, whose parameters they were built with
    inner = indent + "  "
    replaced = (f"{indent}if ({genvar} == 0) begin : g_gates\n"
                f"{inner}{gates} {connections.replace(chr(10), chr(10) + '  ')}\n"
                f"{indent}end else begin : g_rtl\n"
                f"{inner}{block.strip().replace(chr(10), chr(10) + '  ')}\n"
                f"{indent}end")
    return text[:begin] + replaced + text[end:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("--top-source", required=True)
    parser.add_argument("--instance", default="u_core")
    parser.add_argument("--genvar", default="core")
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()

    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    gates = f"{arguments.module}_gates"
    netlist = rename_module(Path(arguments.netlist).read_text(), arguments.module, gates)
    (out / f"{gates}.v").write_text(netlist)

    top = Path(arguments.top_source)
    text = bind_first(top.read_text(), arguments.module, gates, arguments.instance, arguments.genvar)
    (out / top.name).write_text(text)
    print(f"gate one: instance 0 of {arguments.module} bound to {gates} in {out / top.name}")


if __name__ == "__main__":
    main()
