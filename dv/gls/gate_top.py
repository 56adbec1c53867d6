#!/usr/bin/env python3
import re
import sys
from pathlib import Path

# The testbench sets the size parameters of the RTL top, which a netlist no longer has. The
# netlist's top is renamed, and a top of the RTL's name and parameters wraps it and stops a run
# at any size but the one that was built.


def main():
    if len(sys.argv) != 5:
        print("usage: gate_top.py RTL-TOP.v NETLIST.v OUT-NETLIST.v OUT-WRAPPER.v", file=sys.stderr)
        return 2
    rtl, netlist, out_netlist, out_wrapper = (Path(arg) for arg in sys.argv[1:])

    # Sizes of the build
    header = re.search(r"^module\s+(\w+)\s*#\((.*?)\)\s*\(", rtl.read_text(), re.M | re.S)
    if not header:
        print(f"gate_top: {rtl} has no parameter list", file=sys.stderr)
        return 1
    top = header.group(1)
    params = re.findall(r"parameter\s+(\w+)\s*=\s*(\d+)", header.group(2))
    if not params:
        print(f"gate_top: {rtl} has no sized parameter", file=sys.stderr)
        return 1

    # Ports of the netlist
    text = netlist.read_text()
    module = re.search(rf"^module\s+{top}\s*\((.*?)\);", text, re.M | re.S)
    if not module:
        print(f"gate_top: {netlist} has no module {top}", file=sys.stderr)
        return 1
    body_start = module.end()
    body_end = text.index("endmodule", body_start)
    declarations = re.findall(r"^\s*((?:input|output)\s+(?:\[[^\]]+\]\s*)?\\?\S+\s*;)", text[body_start:body_end], re.M)
    ports = [name.strip() for name in module.group(1).split(",")]
    if len(declarations) != len(ports):
        print(f"gate_top: {netlist} declares {len(declarations)} of {len(ports)} ports", file=sys.stderr)
        return 1

    gate = f"{top}_gates"
    out_netlist.write_text(text[: module.start()] + re.sub(rf"^module\s+{top}\b", f"module {gate}", text[module.start():], count=1, flags=re.M))

    lines = [f"// Gate-level netlist of {top} under the RTL's name and parameters.", f"module {top} #("]
    lines += [f"    parameter {name} = {value}{',' if index < len(params) - 1 else ''}" for index, (name, value) in enumerate(params)]
    lines += [") (", ",\n".join(f"    {port}" for port in ports), ");"]
    lines += [f"  {declaration}" for declaration in declarations]
    lines += ["", f"  {gate} u_gates ("]
    lines += [",\n".join(f"      .{port}({port})" for port in ports), "  );", ""]
    condition = " || ".join(f"{name} != {value}" for name, value in params)
    lines += ["  initial begin", f"    if ({condition}) $fatal(1, \"the netlist of {top} is built at its default sizes only\");", "  end", "endmodule", ""]
    out_wrapper.write_text("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
