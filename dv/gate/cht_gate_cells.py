#!/usr/bin/env python3
# =============================================================================
# cht_gate_cells.py : netlist copy with logic cells as assignments
# =============================================================================
"""Usage: cht_gate_cells.py NETLIST OUTPUT LIBERTY...

Writes a copy of NETLIST in which every instance of a combinational cell
of the Liberty files is replaced by one continuous assignment per output,
built from the output's Liberty function, and every flip-flop by a variable
and a process with the function of cht_gate_models.py's behavioral models.
RAM macros stay instances, and every module and net keeps its name. Any
other sequential cell is refused.

Verilator inlines each cell instance into its parent, with a variable and
an assignment for every port, and the netlist's 765,887 instances did not
build in the machine's memory that way. An assignment per output costs a
fraction of that and keeps the module hierarchy."""

import gzip
import re
import sys

CELL_SUFFIX = "_ASAP7_75t_R"
INSTANCE = re.compile(r"^(\s*)(\w+" + CELL_SUFFIX + r")\s+(\\\S+|\w+)\s*\($")
FLOP = re.compile(r"DFF([HL])Q(N?)x\d" + CELL_SUFFIX)
SET_RESET = "DFFASRHQNx1" + CELL_SUFFIX


# -----------------------------------------------------------------------------
# Liberty functions
# -----------------------------------------------------------------------------

def read_liberty(paths):
    functions = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            text = handle.read()
        for match in re.finditer(r"^\s*cell\s*\(\s*(\w+)\s*\)\s*\{", text, re.MULTILINE):
            name = match.group(1)
            end = text.find("\n  cell", match.end())
            body = text[match.end():end if end > 0 else len(text)]
            if re.search(r"^\s*(ff|latch|statetable)\s*\(", body, re.MULTILINE):
                continue
            pins = {}
            for pin in re.finditer(r"^\s*pin\s*\(\s*(\w+)\s*\)\s*\{(.*?)^\s*\}", body,
                                   re.MULTILINE | re.DOTALL):
                direction = re.search(r"direction\s*:\s*(\w+)", pin.group(2))
                function = re.search(r'\bfunction\s*:\s*"([^"]*)"', pin.group(2))
                pins[pin.group(1)] = (direction.group(1) if direction else None,
                                      function.group(1) if function else None)
            outputs = {pin: function for pin, (direction, function) in pins.items()
                       if direction == "output"}
            if outputs and all(outputs.values()):
                functions[name] = outputs
    return functions


# Liberty operators: ! and postfix ' negate, * & and juxtaposition AND,
# + | OR, ^ XOR, 0 and 1 constants
def verilog_function(function, connections):
    tokens = re.findall(r"\w+|[!'*&+|^()]", function)
    out = []
    previous = None
    for token in tokens:
        operand_start = token == "(" or token == "!" or re.fullmatch(r"\w+", token)
        if operand_start and previous is not None and (previous == ")" or previous == "'"
                                                       or re.fullmatch(r"\w+", previous)):
            out.append("&")
        if token == "'":
            raise ValueError(f"postfix negation in '{function}'")
        if token in ("0", "1"):
            out.append(f"1'b{token}")
        elif re.fullmatch(r"\w+", token):
            if token not in connections:
                raise KeyError(f"pin {token} of '{function}' is not connected")
            out.append(f"({connections[token]} )")
        else:
            out.append({"!": "~", "*": "&", "+": "|"}.get(token, token))
        previous = token
    return " ".join(out)


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

# Set wins over reset, as in the PDK's model
def flop_process(indent, cell, name, connections):
    state = "\\" + name.lstrip("\\") + "$q "
    lines = [f"{indent}reg {state};"]
    if cell == SET_RESET:
        lines += [f"{indent}always @(posedge ({connections['CLK']} ) or negedge ({connections['RESETN']} )"
                  f" or negedge ({connections['SETN']} ))",
                  f"{indent}  if (!({connections['SETN']} )) {state} <= 1'b0;",
                  f"{indent}  else if (!({connections['RESETN']} )) {state} <= 1'b1;",
                  f"{indent}  else {state} <= ~({connections['D']} );"]
        output = "QN"
    else:
        edge, inverted = FLOP.fullmatch(cell).groups()
        value = f"~({connections['D']} )" if inverted else f"({connections['D']} )"
        lines.append(f"{indent}always @({'posedge' if edge == 'H' else 'negedge'} ({connections['CLK']} ))"
                     f" {state} <= {value};")
        output = "QN" if inverted else "Q"
    if connections.get(output):
        lines.append(f"{indent}assign {connections[output]} = {state};")
    return "".join(line + "\n" for line in lines)


# Pin connections of one instance, with escaped names read to their space
def parse_connections(text):
    connections = {}
    position = 0
    while True:
        start = text.find(".", position)
        if start < 0:
            return connections
        open_at = text.index("(", start)
        pin = text[start + 1:open_at].strip()
        depth, index = 1, open_at + 1
        while depth:
            character = text[index]
            if character == "\\":
                while not text[index].isspace():
                    index += 1
                continue
            depth += {"(": 1, ")": -1}.get(character, 0)
            index += 1
        connections[pin] = text[open_at + 1:index - 1].strip()
        position = index


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    netlist, output = sys.argv[1:3]
    functions = read_liberty(sys.argv[3:])
    if not functions:
        sys.exit("no combinational cell in the Liberty files")

    converted, kept = 0, {}
    with open(netlist) as source, open(output, "w") as out:
        out.write(f"// Generated by dv/gate/cht_gate_cells.py from {netlist}\n")
        lines = iter(source)
        for line in lines:
            match = INSTANCE.match(line)
            flop = match and (FLOP.fullmatch(match.group(2)) or match.group(2) == SET_RESET)
            if not match or (match.group(2) not in functions and not flop):
                if match:
                    kept[match.group(2)] = kept.get(match.group(2), 0) + 1
                out.write(line)
                continue
            indent, cell, name = match.groups()
            body = []
            for body_line in lines:
                if body_line.strip() == ");":
                    break
                body.append(body_line)
            connections = parse_connections("".join(body))
            if flop:
                out.write(flop_process(indent, cell, name, connections))
                converted += 1
                continue
            for pin, function in functions[cell].items():
                target = connections.get(pin, "")
                if not target:
                    continue
                out.write(f"{indent}assign {target} = {verilog_function(function, connections)};\n")
            converted += 1
    print(f"{converted} cells as assignments and processes, kept as instances: "
          + (", ".join(f"{cell} {count}" for cell, count in sorted(kept.items())) or "none"))
    unknown = [cell for cell in kept if not cell.startswith("fake")]
    if unknown:
        sys.exit(f"{netlist}: no function for cells {', '.join(sorted(unknown))}")


if __name__ == "__main__":
    main()
