#!/usr/bin/env python3
# Gate-level X testbench generator

import argparse
import re
import sys

CLOCK = "clk"
RESET = "rst_n"
DECLARATION = re.compile(
    r"^(input|output|inout)\s+(?:wire\s+|reg\s+)?(?:\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\]\s*)?(.+)$",
    re.S)


def fail(message):
    print(f"gate_tb: {message}", file=sys.stderr)
    sys.exit(1)


def identifier(name):
    if name.startswith("\\"):
        return name + " "
    return name


def module_text(path, top):
    with open(path, encoding="utf-8", errors="replace") as netlist:
        text = netlist.read()
    pattern = re.compile(r"\bmodule\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
    for match in pattern.finditer(text):
        name = match.group(1)
        if name.lstrip("\\") != top:
            continue
        end = text.find("endmodule", match.end())
        if end < 0:
            fail(f"module {top} in {path} has no endmodule")
        return name, text[match.end():end]
    fail(f"no module {top} in {path}")


def port_list(body):
    header_end = body.find(";")
    header = body[:header_end].rstrip().rstrip(")")
    order = [name.strip() for name in header.split(",") if name.strip()]
    ports = {}
    for statement in body[header_end + 1:].split(";"):
        statement = re.sub(r"\(\*.*?\*\)", " ", statement, flags=re.S).strip()
        match = DECLARATION.match(statement)
        if not match:
            continue
        direction, msb, lsb, names = match.groups()
        width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
        for name in names.split(","):
            ports[name.strip()] = (direction, width)
    missing = [name for name in order if name not in ports]
    if missing:
        fail(f"ports without a declaration: {' '.join(missing)}")
    if not order:
        fail("the module has no ports")
    return [(name, *ports[name]) for name in order]


def read_rules(path, unit):
    reset_cycles = None
    exclusions = []
    qualifiers = []
    drives = []
    tracks = []
    with open(path, encoding="utf-8") as rules:
        for number, line in enumerate(rules, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = [field.strip() for field in line.split("\t") if field.strip()]
            if fields[0] == "reset" and len(fields) == 4:
                if fields[1] in (unit, "*") and (reset_cycles is None or fields[1] == unit):
                    reset_cycles = int(fields[2])
            elif fields[0] == "exclude" and len(fields) == 5:
                if fields[1] == unit:
                    exclusions.append((fields[2], fields[3], fields[4]))
            elif fields[0] == "qualify" and len(fields) == 5:
                if fields[1] == unit:
                    qualifiers.append((fields[2], fields[3], fields[4]))
            elif fields[0] == "drive" and len(fields) == 5:
                if fields[1] == unit:
                    drives.append((fields[2], fields[3], fields[4]))
            elif fields[0] == "track" and len(fields) == 6:
                if fields[1] == unit:
                    tracks.append((fields[2], int(fields[3]), fields[4], fields[5]))
            else:
                fail(f"{path}:{number}: cannot parse the rule")
    return reset_cycles, exclusions, qualifiers, drives, tracks


def random_value(width):
    words = (width + 31) // 32
    if words == 1:
        return "$random(seed)"
    return "{" + ", ".join(["$random(seed)"] * words) + "}"


def testbench(module, unit, ports, reset_cycles, random_cycles, exclusions, qualifiers,
              drives, tracks, parameters):
    inputs = [(name, width) for name, direction, width in ports
              if direction == "input" and name not in (CLOCK, RESET)]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    inouts = [name for name, direction, _ in ports if direction == "inout"]
    names = {name for name, _, _ in ports}
    if inouts:
        fail(f"inout ports are not supported: {' '.join(inouts)}")
    for port in (CLOCK, RESET):
        if port not in names:
            fail(f"the module has no {port} port")
    for output, _, _ in exclusions:
        if output not in dict(outputs):
            fail(f"an exclusion names {output}, which is no output of tcb_{unit}")
    widths = dict(outputs)
    for name, _, _, _ in tracks:
        if name in names:
            fail(f"a track rule names {name}, which is a port of tcb_{unit}")
    for name, _, _ in drives:
        if name not in dict(inputs):
            fail(f"a drive rule names {name}, which is no input of tcb_{unit}")
    qualified = {}
    for output, valid, _ in qualifiers:
        if output not in widths or valid not in widths:
            fail(f"a qualifier names {output} or {valid}, which is no output of tcb_{unit}")
        if widths[output] % widths[valid]:
            fail(f"{output} has no whole element for each bit of {valid}")
        if output in dict((name, None) for name, _, _ in exclusions):
            fail(f"{output} has both a qualifier and an exclusion")
        qualified[output] = (valid, widths[valid], widths[output] // widths[valid])

    lines = []
    add = lines.append
    add("// Gate-level X check of one unit")
    add("")
    add("`timescale 1ns / 10ps")
    add("")
    add("module tb_gate;")
    add("")
    add(f"  localparam RESET_CYCLES = {reset_cycles};")
    add(f"  localparam RANDOM_CYCLES = {random_cycles};")
    add("")
    add("  reg clk = 1'b0;")
    add("  reg rst_n = 1'b0;")
    for name, width in inputs:
        add(f"  reg [{width - 1}:0] {identifier(name)};")
    for name, width in outputs:
        add(f"  wire [{width - 1}:0] {identifier(name)};")
    add("")
    if parameters:
        overrides = ", ".join(f".{name}({value})" for name, value in parameters)
        add(f"  {identifier(module)} #({overrides}) dut (")
    else:
        add(f"  {identifier(module)} dut (")
    connections = [f"      .{identifier(name)}({identifier(name)})" for name, _, _ in ports]
    add(",\n".join(connections))
    add("  );")
    add("")
    for name, width, _, _ in tracks:
        add(f"  reg [{width - 1}:0] {name} = {width}'d0;")
    add("  always #1.11 clk = ~clk;")
    add("")
    count = len(outputs)
    add("  integer seed;")
    add("  integer cycle;")
    add("  integer index;")
    add("  integer element;")
    add("  reg element_unknown;")
    add("  integer errors = 0;")
    add("  integer excluded = 0;")
    add(f"  integer unknown_reset[0:{count - 1}];")
    add(f"  integer unknown_random[0:{count - 1}];")
    add(f"  integer first_random[0:{count - 1}];")
    add("")

    add("  // Update the tracked values from the inputs of this cycle")
    add("  task update_tracks;")
    add("    begin")
    if tracks:
        add("      #0;")
    for name, _, expression, _ in tracks:
        add(f"      {name} = {expression};")
    add("    end")
    add("  endtask")
    add("")
    add("  // Drive every input with a random known value, then apply the drive rules")
    add("  task drive_inputs;")
    add("    begin")
    for name, width in inputs:
        add(f"      {identifier(name)} = {random_value(width)};")
    if drives:
        add("      #0;")
    for name, expression, _ in drives:
        add(f"      {identifier(name)} = {expression};")
    add("      if (rst_n) update_tracks();")
    add("    end")
    add("  endtask")
    add("")

    add("  // Count an unknown output in this cycle")
    add("  task unknown(input integer output_index);")
    add("    begin")
    add("      errors = errors + 1;")
    add("      if (!rst_n) unknown_reset[output_index] = 1;")
    add("      else begin")
    add("        if (unknown_random[output_index] == 0) first_random[output_index] = cycle;")
    add("        unknown_random[output_index] = unknown_random[output_index] + 1;")
    add("      end")
    add("    end")
    add("  endtask")
    add("")

    add("  // Require every output to be known, outside the listed exclusions")
    add("  task check_outputs;")
    add("    begin")
    for index, (name, width) in enumerate(outputs):
        rules = [condition for output, condition, _ in exclusions if output == name]
        test = f"^{identifier(name)} === 1'bx"
        if name in qualified:
            valid, elements, size = qualified[name]
            add("      element_unknown = 1'b0;")
            add(f"      for (element = 0; element < {elements}; element = element + 1)")
            add(f"        if ({identifier(valid)}[element] !== 1'b0 &&")
            add(f"            ^{identifier(name)}[element*{size}+:{size}] === 1'bx)")
            add("          element_unknown = 1'b1;")
            add(f"      if (element_unknown) unknown({index});")
            add(f"      else if ({test}) excluded = excluded + 1;")
        elif rules:
            exempt = " || ".join(f"({condition})" for condition in rules)
            add(f"      if ({test}) begin")
            add(f"        if ({exempt}) excluded = excluded + 1;")
            add(f"        else unknown({index});")
            add("      end")
        else:
            add(f"      if ({test}) unknown({index});")
    add("    end")
    add("  endtask")
    add("")

    add("  // List every output that was unknown")
    add("  task report_outputs;")
    add("    begin")
    for index, (name, width) in enumerate(outputs):
        add(f"      if (unknown_reset[{index}] != 0)")
        add(f"        $display(\"gate: tcb_{unit} {name} unknown at the end of reset\");")
        add(f"      if (unknown_random[{index}] != 0)")
        add(f"        $display(\"gate: tcb_{unit} {name} unknown in %0d random cycles from cycle %0d\",")
        add(f"                 unknown_random[{index}], first_random[{index}]);")
    add("    end")
    add("  endtask")
    add("")

    add("  initial begin")
    add("    if (!$value$plusargs(\"seed=%d\", seed)) seed = 1;")
    add(f"    $display(\"gate: tcb_{unit}, {len(inputs)} inputs, {len(outputs)} outputs, "
        "seed %0d\", seed);")
    for output, condition, reason in exclusions:
        add(f"    $display(\"gate: tcb_{unit} excludes {output} while {condition}, {reason}\");")
    for name, _, expression, reason in tracks:
        add(f"    $display(\"gate: tcb_{unit} tracks {name} = {expression}, {reason}\");")
    for name, expression, reason in drives:
        add(f"    $display(\"gate: tcb_{unit} drives {name} = {expression}, {reason}\");")
    for output, valid, reason in qualifiers:
        add(f"    $display(\"gate: tcb_{unit} checks {output} only where {valid} is set, "
            f"{reason}\");")
    add(f"    for (index = 0; index < {count}; index = index + 1) begin")
    add("      unknown_reset[index] = 0;")
    add("      unknown_random[index] = 0;")
    add("    end")
    add("")
    add("    // Hold reset from unknown state with known inputs")
    add("    cycle = 0;")
    add("    drive_inputs();")
    add("    repeat (RESET_CYCLES) begin")
    add("      @(negedge clk);")
    add("      drive_inputs();")
    add("    end")
    add("    #0.9 check_outputs();")
    add("    $display(\"gate: %0d cycles in reset, %0d unknown outputs\", RESET_CYCLES, errors);")
    add("")
    add("    // Release reset and drive random inputs")
    add("    rst_n = 1'b1;")
    add("    update_tracks();")
    add("    for (cycle = 1; cycle <= RANDOM_CYCLES; cycle = cycle + 1) begin")
    add("      @(negedge clk);")
    add("      drive_inputs();")
    add("      #0.9 check_outputs();")
    add("    end")
    add("    $display(\"gate: %0d random cycles, %0d unknown output cycles, %0d excluded\", "
        "RANDOM_CYCLES, errors, excluded);")
    add("    report_outputs();")
    add("")
    add(f"    if (errors == 0) $display(\"gate: tcb_{unit} PASS\");")
    add(f"    else $display(\"gate: tcb_{unit} FAIL, %0d unknown output cycles\", errors);")
    add("    $finish;")
    add("  end")
    add("")
    add("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Write a gate-level X testbench for a unit netlist")
    parser.add_argument("netlist")
    parser.add_argument("--unit", required=True, help="unit name without the tcb_ prefix")
    parser.add_argument("--top", help="module name in the netlist, tcb_<unit> by default")
    parser.add_argument("--rules", required=True, help="reset lengths and exclusions")
    parser.add_argument("--random-cycles", type=int, default=200)
    parser.add_argument("--parameter", action="append", default=[], metavar="NAME=VALUE",
                        help="parameter of the instance, for a unit's RTL in place of its netlist")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    parameters = []
    for text in args.parameter:
        name, _, value = text.partition("=")
        if not re.fullmatch(r"[A-Za-z_]\w*", name) or not value:
            fail(f"a parameter is given as {text}, not as NAME=VALUE")
        parameters.append((name, value))

    top = args.top or f"tcb_{args.unit}"
    module, body = module_text(args.netlist, top)
    ports = port_list(body)
    reset_cycles, exclusions, qualifiers, drives, tracks = read_rules(args.rules, args.unit)
    if reset_cycles is None:
        fail(f"the rules give no reset length for tcb_{args.unit}")
    with open(args.output, "w", encoding="utf-8") as output:
        output.write(testbench(module, args.unit, ports, reset_cycles, args.random_cycles,
                               exclusions, qualifiers, drives, tracks, parameters))
    print(f"gate_tb: tcb_{args.unit}, {len(ports)} ports, reset {reset_cycles} cycles, "
          f"{len(exclusions)} exclusions, {len(qualifiers)} qualified outputs, "
          f"{len(drives)} driven inputs, {len(tracks)} tracked values, written to {args.output}")


if __name__ == "__main__":
    main()
