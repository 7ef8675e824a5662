#!/usr/bin/env python3
"""Gate-level simulation of a synthesized or routed netlist in Icarus Verilog with the ASAP7 cells."""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELLS = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"
LIBS = FLOW_HOME / "platforms" / "asap7" / "lib" / "NLDM"
PERIOD_NS = 2.713
RESET_CYCLES = 8
CHECK_CYCLES = 4
PASS_LINE = "PASS every checked output known"

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;")
RESET_NAME = re.compile(r"(\w+_)?rst_n")
REG = re.compile(r"^(\s*reg (?:\[\d+:\d+\] )?\S+) ?;$", re.M)
MACRO = re.compile(r"^\s*(fakeram7_\w+|fakeregfile_\w+)\s", re.M)
TEST = re.compile(r"@cocotb\.test\([^)]*\)\s*\nasync def (\w+)")
LIB_GROUP = re.compile(r"(\w+)\s*\(\s*\"?(\w*)\"?\s*\)\s*\{")

# A macro kind is told by its pins. The one-port RAM reads the old word in a write cycle, and so
# does the register file at one address, as the RAM wrapper expects. A write with an unknown
# enable, or an unknown address while enabled, makes every word unknown, and a cycle without a
# read leaves the read data unknown.
MACRO_KINDS = {
    "one-port RAM": {
        "pins": {"clk", "ce_in", "we_in", "addr_in", "wd_in", "rd_out"},
        "address": "addr_in",
        "data": "rd_out",
        "body": [
            "  always @(posedge clk) begin",
            "    if (ce_in !== 1'b0 && we_in !== 1'b0 &&",
            "        (ce_in !== 1'b1 || we_in !== 1'b1 || ^addr_in === 1'bx))",
            "      for (word = 0; word < $size(mem); word = word + 1) mem[word] <= 'x;",
            "    else if (ce_in && we_in)",
            "      mem[addr_in] <= wd_in;",
            "    if (ce_in === 1'b1)",
            "      rd_out <= mem[addr_in];",
            "    else",
            "      rd_out <= 'x;",
            "  end",
        ],
    },
    "register file": {
        "pins": {"rclk", "ren_in", "raddr_in", "rdata_out",
                 "wclk", "wen_in", "waddr_in", "wdata_in", "wmask_in"},
        "address": "raddr_in",
        "data": "rdata_out",
        "body": [
            "  always @(posedge wclk) begin",
            "    if (wen_in !== 1'b0 && (wen_in !== 1'b1 || ^waddr_in === 1'bx))",
            "      for (word = 0; word < $size(mem); word = word + 1) mem[word] <= 'x;",
            "    else if (wen_in)",
            "      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);",
            "  end",
            "",
            "  always @(posedge rclk) begin",
            "    if (ren_in === 1'b1)",
            "      rdata_out <= mem[raddr_in];",
            "    else",
            "      rdata_out <= 'x;",
            "  end",
        ],
    },
}


def cell_models(netlists, work):
    # dff.v and empty.v are the flow's stand-ins for Verilator, the SEQ file holds the real flops
    models = sorted(CELLS.glob("asap7sc7p5t_*.v"))
    if not models:
        raise SystemExit(f"no cell models in {CELLS}")

    macros = set()
    for netlist in netlists:
        macros.update(MACRO.findall(netlist.read_text()))
    for macro in sorted(macros):
        model = work / f"{macro}.v"
        model.write_text(macro_model(macro))
        models.append(model)
    return models


def liberty_groups(text):
    """Kind, name and body of each group at the top level of a Liberty text."""
    position = 0
    while match := LIB_GROUP.search(text, position):
        depth = 1
        end = match.end()
        while depth:
            end = min((text.find(brace, end) for brace in "{}" if text.find(brace, end) >= 0),
                      default=-1)
            if end < 0:
                raise SystemExit("unbalanced braces in a Liberty view")
            depth += 1 if text[end] == "{" else -1
            end += 1
        yield match.group(1), match.group(2), text[match.end():end - 1]
        position = end


def liberty_pins(macro):
    """Direction and width of every pin of a macro, from its Liberty view."""
    path = LIBS / f"{macro}.lib"
    if not path.is_file():
        raise SystemExit(f"no Liberty view of {macro} in {LIBS}")
    library = next((body for kind, _, body in liberty_groups(path.read_text()) if kind == "library"), "")
    widths = {}
    pins = {}
    for kind, name, body in liberty_groups(library):
        if kind == "type":
            widths[name] = int(re.search(r"bit_width\s*:\s*(\d+)", body).group(1))
        elif kind == "cell" and name == macro:
            for pin_kind, pin, pin_body in liberty_groups(body):
                if pin_kind not in ("pin", "bus"):
                    continue
                direction = re.search(r"direction\s*:\s*(\w+)", pin_body).group(1)
                width = 1
                if pin_kind == "bus":
                    width = widths[re.search(r"bus_type\s*:\s*(\w+)", pin_body).group(1)]
                pins[pin] = (direction, width)
    if not pins:
        raise SystemExit(f"no pins of {macro} in {path}")
    return pins


def macro_model(macro):
    # The platform's own models do not all compile (one-port pins on a register file, a stray
    # end), and they OR the write data into the old word, which keeps a word that starts at X
    # unknown. A plain model is written instead from the pins of the macro's Liberty view.
    pins = liberty_pins(macro)
    depth, bits = map(int, re.fullmatch(r"\w+?_(\d+)x(\d+)", macro).groups())
    kind = next((kind for kind in MACRO_KINDS.values() if kind["pins"] == set(pins)), None)
    if kind is None:
        raise SystemExit(f"{macro} has pins {sorted(pins)} of no known macro kind")
    if pins[kind["data"]][1] != bits or (depth - 1).bit_length() != pins[kind["address"]][1]:
        raise SystemExit(f"pins of {macro} do not match {depth} words of {bits} bits")

    lines = [f"module {macro} ("]
    lines.append(",\n".join(f"  {name}" for name in pins))
    lines.append(");")
    for name, (direction, width) in pins.items():
        vector = f" [{width - 1}:0]" if width > 1 else ""
        declaration = "output reg" if direction == "output" else "input"
        lines.append(f"  {declaration}{vector} {name};")
    lines.append("")
    lines.append(f"  reg [{bits - 1}:0] mem[0:{depth - 1}];")
    lines.append("  integer word;")
    lines.append("")
    lines += kind["body"]
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def top_ports(netlist, top):
    ports = []
    inside = False
    for line in netlist.read_text().splitlines():
        if re.match(rf"^\s*module\s+{re.escape(top)}\s*\(", line):
            inside = True
        elif inside and re.match(r"^\s*endmodule", line):
            break
        elif inside and (match := PORT.match(line)):
            direction, high, low, name = match.groups()
            width = abs(int(high) - int(low)) + 1 if high is not None else 1
            ports.append((direction, name, width))
    if not ports:
        raise SystemExit(f"no ports of {top} in {netlist}")
    return ports


def elaborated_ports(top, params):
    """Ports of the RTL top by name, and the symbols and scopes of slang's AST of rtl/olm_top.f."""
    overrides = []
    for name, value in zip(params[::2], params[1::2]):
        overrides += ["-G", f"{name}={value}"]
    with tempfile.TemporaryDirectory() as work:
        ast = Path(work) / "ast.json"
        build = subprocess.run(["slang", "-q", "-D", "SYNTHESIS",
                                "-F", str(ROOT / "rtl" / "olm_top.f"), "--top", top, *overrides,
                                "--ast-json", str(ast), "--ast-json-detailed-types"],
                               capture_output=True, text=True)
        if build.returncode != 0 or not ast.is_file():
            raise SystemExit(f"slang could not elaborate {top}:\n{build.stdout}{build.stderr}")
        tree = json.loads(ast.read_text())

    # A type is referred to as "<address> <scope>.<name>" or "<address> <package>::<name>". The
    # address of a type parameter's own type is not that of its symbol, so the name is the
    # fallback, looked up in the packages and in the top's body.
    symbols = {}
    scopes = {}
    nodes = [tree]
    while nodes:
        node = nodes.pop()
        if isinstance(node, dict):
            if "addr" in node:
                symbols.setdefault(node["addr"], node)
            if node.get("kind") == "Package":
                scopes[node["name"]] = {member.get("name"): member for member in node["members"]}
            nodes.extend(node.values())
        elif isinstance(node, list):
            nodes.extend(node)
    instance = next((node for node in tree["design"]["members"]
                     if node.get("kind") == "Instance" and node.get("name") == top), None)
    if instance is None:
        raise SystemExit(f"no instance of {top} in slang's AST")
    members = instance["body"]["members"]
    scopes[top] = {member.get("name"): member for member in members if member.get("kind") != "Port"}
    ports = {member["name"]: member for member in members if member.get("kind") == "Port"}
    return ports, {"symbols": symbols, "scopes": scopes}


def resolve_type(node, ast):
    """The type behind references, type parameters and aliases."""
    while True:
        if isinstance(node, str):
            address, name = node.split(maxsplit=1)
            scope, _, member = name.replace("::", ".").rpartition(".")
            node = ast["symbols"].get(int(address)) or ast["scopes"].get(scope, {}).get(member)
            if node is None:
                raise SystemExit(f"the type {name} in slang's AST refers to no symbol")
        elif node.get("kind") in ("TypeParameter", "Port", "Variable", "Net"):
            node = node["type"]
        elif node.get("kind") == "TypeAlias":
            node = node["target"]
        else:
            return node


def type_width(node, ast):
    node = resolve_type(node, ast)
    kind = node.get("kind")
    if kind == "ScalarType":
        return 1
    if kind == "PackedArrayType":
        high, low = map(int, re.fullmatch(r"\[(-?\d+):(-?\d+)\]", node["range"]).groups())
        return (abs(high - low) + 1) * type_width(node["elementType"], ast)
    if kind == "PackedStructType":
        return sum(type_width(field["type"], ast) for field in node["members"]
                   if field.get("kind") == "Field")
    if kind == "EnumType":
        return type_width(node["baseType"], ast)
    raise SystemExit(f"no width for a {kind} in slang's AST")


def data_ranges(specs, top, params, widths):
    """Bit ranges by port, from names (the whole port) or fields of a packed struct port
    (evt.ce_group), whose offsets come from the elaborated RTL, so they follow the package."""
    ranges = {}
    ports = ast = None
    for spec in specs:
        match = re.fullmatch(r"(\w+)(?:\.(\w+))?", spec)
        if not match:
            raise SystemExit(f"cannot read data output {spec}")
        name, field_name = match.groups()
        if field_name is None:
            ranges.setdefault(name, []).append(None)
            continue

        if ports is None:
            ports, ast = elaborated_ports(top, params)
        if name not in ports:
            raise SystemExit(f"{top} has no port {name} in the RTL")
        struct = resolve_type(ports[name], ast)
        if struct.get("kind") != "PackedStructType":
            raise SystemExit(f"port {name} of {top} is not a packed struct")
        width = type_width(struct, ast)
        if name in widths and widths[name] != width:
            raise SystemExit(f"port {name} has {widths[name]} bits in the netlist and {width} "
                             f"in the RTL, so the netlist is not of this RTL")
        field = next((member for member in struct["members"]
                      if member.get("kind") == "Field" and member["name"] == field_name), None)
        if field is None:
            raise SystemExit(f"port {name} of {top} has no field {field_name}")
        low = field["bitOffset"]
        high = low + type_width(field["type"], ast) - 1
        print(f"data field {name}.{field_name} is {name}[{high}:{low}]")
        ranges.setdefault(name, []).append((high, low))
    return ranges


def checked_ranges(width, excluded):
    if None in excluded:
        return []
    checked = [bit for bit in range(width) if not any(low <= bit <= high for high, low in excluded)]
    ranges = []
    for bit in checked:
        if ranges and ranges[-1][0] == bit - 1:
            ranges[-1][0] = bit
        else:
            ranges.append([bit, bit])
    return [tuple(pair) for pair in reversed(ranges)]


def reset_bench(top, ports, clock, resets, data):
    lines = ["`timescale 1ns/1ps", "module olm_gate_reset_tb;"]
    for direction, name, width in ports:
        kind = "reg" if direction == "input" else "wire"
        vector = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"  {kind} {vector}{name};")
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"    .{name}({name})" for _, name, _ in ports))
    lines.append("  );")
    lines.append("  integer unknown = 0;")
    lines.append(f"  always #{PERIOD_NS / 2:.4f} {clock} = ~{clock};")

    lines.append("  task check_outputs;")
    lines.append("  begin")
    for direction, name, width in ports:
        if direction != "output":
            continue
        for high, low in checked_ranges(width, data.get(name, [])):
            bits = f"{name}[{high}:{low}]" if width > 1 else name
            lines.append(f"    if (^{bits} === 1'bx) begin unknown = unknown + 1; "
                         f"$display(\"unknown {bits} at %0t: %b\", $time, {bits}); end")
    lines.append("  end")
    lines.append("  endtask")

    # idle inputs and every reset from the first instant, while every flop starts at X
    lines.append("  initial begin")
    for direction, name, _ in ports:
        if direction == "input" and name != clock and name not in resets:
            lines.append(f"    {name} = 0;")
    lines.append(f"    {clock} = 0;")
    for reset in resets:
        lines.append(f"    {reset} = 0;")
    lines.append(f"    repeat ({RESET_CYCLES}) @(posedge {clock});")
    lines.append(f"    @(negedge {clock});")
    lines.append("    check_outputs;")
    for reset in resets:
        lines.append(f"    {reset} = 1;")
    lines.append(f"    repeat ({CHECK_CYCLES}) begin")
    lines.append(f"      @(negedge {clock});")
    lines.append("      check_outputs;")
    lines.append("    end")
    lines.append(f"    if (unknown == 0) $display(\"{PASS_LINE}\");")
    lines.append("    else $display(\"FAIL %0d unknown output samples\", unknown);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def compile_notices(stderr):
    # edge paths with ifnone in the cell models only draw a notice, as specify blocks are not used
    return "\n".join(line for line in stderr.splitlines() if "ifnone with an edge-sensitive" not in line)


def reset_inputs(ports):
    return [name for direction, name, width in ports
            if direction == "input" and width == 1 and RESET_NAME.fullmatch(name)]


def check_reset(args):
    ports = top_ports(args.netlist, args.top)
    widths = {name: width for _, name, width in ports}
    data = data_ranges(args.data, args.top, args.params, widths)
    names = {name for _, name, _ in ports}
    resets = args.reset or reset_inputs(ports)
    if not resets:
        raise SystemExit(f"{args.top} has no reset input")
    for name in [args.clock, *resets, *data]:
        if name not in names:
            raise SystemExit(f"{args.top} has no port {name}")
    print(f"resets released together: {' '.join(resets)}")

    args.work.mkdir(parents=True, exist_ok=True)
    bench = args.work / "olm_gate_reset_tb.v"
    bench.write_text(reset_bench(args.top, ports, args.clock, resets, data))
    image = args.work / "olm_gate_reset_tb.vvp"
    # hardened blocks are instances of their own routed netlists
    blocks = [block.resolve() for block in args.blocks]
    for block in blocks:
        if not block.is_file():
            raise SystemExit(f"no block netlist {block}")
    netlists = [args.netlist.resolve(), *blocks]
    sources = [bench, *netlists, *cell_models(netlists, args.work)]
    build = subprocess.run(["iverilog", "-g2012", "-o", str(image), "-s", "olm_gate_reset_tb",
                            *map(str, sources)], capture_output=True, text=True)
    print(compile_notices(build.stderr), file=sys.stderr)
    if build.returncode != 0:
        return 1
    result = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True)
    print(result.stdout, end="")
    print(result.stderr, end="", file=sys.stderr)
    return 0 if result.returncode == 0 and PASS_LINE in result.stdout else 1


def run_tests(args):
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    args.work.mkdir(parents=True, exist_ok=True)
    sources = [args.netlist.resolve(), *cell_models([args.netlist], args.work)]

    # The testbench wrapper and the other units stay RTL, converted by Yosys because Icarus
    # does not read the package. Their registers start at zero, as Verilator randomizes them,
    # while every flop of the netlist under test still starts at X. Without RTL sources the
    # netlist's own top is the testbench top. The netlist's module has no parameters, so the
    # testbench's configuration override is dropped with a warning, and a netlist of another
    # configuration fails on its port widths instead.
    if args.sources:
        wrapper = args.work / f"{args.toplevel}_rtl.v"
        script = "; ".join([
            f"read_verilog -lib {args.netlist.resolve()}",
            f"read_slang -D SYNTHESIS -Wno-undefined-param-override "
            f"{' '.join(str(s.resolve()) for s in args.sources)} --top {args.toplevel}",
            f"hierarchy -top {args.toplevel}",
            "proc", "memory_map", "bwmuxmap", "opt_clean",
            f"write_verilog -noattr {wrapper}",
        ])
        if subprocess.run(["yosys", "-q", "-p", script]).returncode != 0:
            return 1
        wrapper.write_text(REG.sub(r"\1 = 0;", wrapper.read_text()))
        sources.insert(0, wrapper)

    names = TEST.findall((args.test_dir / f"{args.test_module}.py").read_text())
    for name in args.exclude:
        if name not in names:
            raise SystemExit(f"{args.test_module} has no test {name}")
    selected = [name for name in names if name not in args.exclude]

    sys.path[:0] = [str(ROOT / "dv"), str(ROOT / "dv" / "model"), str(args.test_dir.resolve())]
    runner = get_runner("icarus")
    build_dir = args.work / "sim"
    runner.build(sources=sources, hdl_toplevel=args.toplevel, build_dir=build_dir,
                 timescale=("1ns", "1ps"), always=True)
    extra_env = dict(setting.split("=", 1) for setting in args.env)
    results = runner.test(hdl_toplevel=args.toplevel, test_module=args.test_module,
                          build_dir=build_dir, test_dir=args.work, testcase=selected,
                          extra_env=extra_env)
    count, failed = get_results(Path(results))
    print(f"{count} tests run of {len(selected)}, {failed} failed")
    return 0 if count == len(selected) and failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    actions = parser.add_subparsers(dest="action", required=True)

    reset = actions.add_parser("reset", help="reset from X, then every output but data known")
    reset.add_argument("netlist", type=Path)
    reset.add_argument("top")
    reset.add_argument("--work", type=Path, required=True)
    reset.add_argument("--clock", default="clk")
    reset.add_argument("--reset", nargs="*", default=[],
                       help="reset inputs, by default every one-bit input named rst_n or *_rst_n")
    reset.add_argument("--data", nargs="*", default=[],
                       help="outputs or fields of a struct output (evt.ce_group) qualified by a "
                            "valid, left unchecked")
    reset.add_argument("--params", nargs="*", default=[],
                       help="parameters of the netlist's top as name and value pairs, as in "
                            "VERILOG_TOP_PARAMS, for the field offsets")
    reset.add_argument("--blocks", nargs="*", type=Path, default=[],
                       help="routed netlists of the hardened blocks that the netlist instantiates")

    test = actions.add_parser("test", help="cocotb tests of a unit testbench on the netlist")
    test.add_argument("netlist", type=Path)
    test.add_argument("--toplevel", required=True, help="testbench top module")
    test.add_argument("--sources", nargs="*", type=Path, default=[],
                      help="RTL around the netlist, none if the netlist is the testbench top")
    test.add_argument("--test-module", required=True)
    test.add_argument("--test-dir", type=Path, required=True)
    test.add_argument("--exclude", nargs="*", default=[], help="tests that need RTL names")
    test.add_argument("--env", nargs="*", default=[], help="NAME=VALUE settings of the test run")
    test.add_argument("--work", type=Path, required=True)

    args = parser.parse_args()
    if not args.netlist.is_file():
        raise SystemExit(f"no netlist {args.netlist}")
    return check_reset(args) if args.action == "reset" else run_tests(args)


if __name__ == "__main__":
    sys.exit(main())
