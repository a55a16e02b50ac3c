#!/usr/bin/env python3
# ============================================================================
# gls_netlist.py
# Netlist cells as assignments and processes
# ============================================================================

import argparse
import re
import sys

PRIMITIVES = {"and": " & ", "or": " | ", "xor": " ^ ", "nand": " & ", "nor": " | ",
              "xnor": " ^ ", "not": None, "buf": None}
INVERTED = {"nand", "nor", "xnor", "not"}


# ----------------------------------------------------------------------------
# Cell functions
# ----------------------------------------------------------------------------
# Each output's expression is built from the gate primitives of the cell's
# own model, with its input pins as format fields. The specify block and the
# timing gates after "// Timing" are dropped.
def read_cells(paths):
    cells = {}
    text = "".join(open(path).read() for path in paths)
    for match in re.finditer(r"^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule", text, re.S | re.M):
        name, body = match.group(1), match.group(3)
        body = body.split("// Timing")[0]
        if "specify" in body or re.search(r"\b(altos_\w+|always|reg)\b", body):
            continue
        outputs = re.findall(r"^\s*output\s+([\w\s,]+);", body, re.M)
        inputs = re.findall(r"^\s*input\s+([\w\s,]+);", body, re.M)
        outputs = [n.strip() for group in outputs for n in group.split(",")]
        inputs = [n.strip() for group in inputs for n in group.split(",")]
        if not outputs:
            continue
        drivers = {}
        for gate in re.finditer(r"^\s*(\w+)\s*\(([^;]*)\)\s*;", body, re.M):
            kind, pins = gate.group(1), [p.strip() for p in gate.group(2).split(",")]
            if kind not in PRIMITIVES:
                raise SystemExit(f"{name}: gate {kind} not understood")
            drivers[pins[0]] = (kind, pins[1:])

        def expand(net, depth=0):
            if net in inputs:
                return "{" + net + "}"
            if re.fullmatch(r"1'b[01]", net):
                return net
            if depth > 50 or net not in drivers:
                raise SystemExit(f"{name}: net {net} has no driver")
            kind, operands = drivers[net]
            terms = [expand(o, depth + 1) for o in operands]
            if PRIMITIVES[kind] is None:
                inner = terms[0]
            else:
                inner = "(" + PRIMITIVES[kind].join(terms) + ")"
            return "~" + inner if kind in INVERTED else inner

        cells[name] = {out: expand(out) for out in outputs}
    return cells


# ----------------------------------------------------------------------------
# Flops
# ----------------------------------------------------------------------------
# (edge, output pin, inverted) by cell name. SETN wins over RESETN, as in the
# platform's UDP (altos_dff_sr_0).
FLOPS = {
    r"DFFHQNx\d_ASAP7_75t_R": ("posedge", "QN", True),
    r"DFFHQx4_ASAP7_75t_R": ("posedge", "Q", False),
    r"DFFLQNx\d_ASAP7_75t_R": ("negedge", "QN", True),
    r"DFFLQx4_ASAP7_75t_R": ("negedge", "Q", False),
    r"DFFASRHQNx1_ASAP7_75t_R": ("posedge", "QN", True),
}
CONSTANT = re.compile(r"1'[bh]([01])")


def flop_kind(cell):
    for pattern, kind in FLOPS.items():
        if re.fullmatch(pattern, cell):
            return kind
    return None


def flop(cell, pins, index):
    edge, output, inverted = flop_kind(cell)
    target = pins.get(output, "")
    if not target:
        return ""
    state = f"cell_state_{index}"
    data = ("~" if inverted else "") + "(" + pins["D"] + " )"
    events = [f"{edge} {pins['CLK']}"]
    assignment = f"{state} <= {data};"
    if "RESETN" in pins:
        reset_value, set_value = ("1'b1", "1'b0") if inverted else ("1'b0", "1'b1")
        for pin, value in (("RESETN", reset_value), ("SETN", set_value)):
            level = CONSTANT.fullmatch(pins[pin])
            if level and level.group(1) == "1":
                continue
            if level:
                raise SystemExit(f"{cell}: {pin} tied low")
            events.append(f"negedge {pins[pin]}")
            assignment = f"if (!{pins[pin]}) {state} <= {value}; else {assignment}"
    return (f"  reg {state};\n"
            f"  always @({' or '.join(events)}) {assignment}\n"
            f"  assign {target} = {state};\n")


# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------
# Yosys writes one instance per statement and one pin per line. Attribute
# lines are dropped with the instances they precede.
INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+\s|\S+)\s*\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\s*$")


def rewrite(netlist, cells, out):
    pending = None
    replaced = 0
    for line in netlist:
        if pending is not None:
            pin = PIN.match(line)
            if pin:
                pending[1][pin.group(1)] = pin.group(2).strip()
                continue
            if line.strip() != ");":
                raise SystemExit(f"unexpected line in instance of {pending[0]}: {line}")
            cell, pins = pending
            pending = None
            replaced += 1
            if cell not in cells:
                out.write(flop(cell, pins, replaced))
                continue
            for output, expression in cells[cell].items():
                target = pins.get(output, "")
                if not target:
                    continue
                values = {}
                for name in re.findall(r"\{(\w+)\}", expression):
                    if not pins.get(name):
                        raise SystemExit(f"{cell}: input {name} is not connected")
                    values[name] = "(" + pins[name] + " )"
                out.write(f"  assign {target} = {expression.format(**values)};\n")
            continue
        if ATTRIBUTE.match(line):
            continue
        instance = INSTANCE.match(line)
        if instance and (instance.group(1) in cells or flop_kind(instance.group(1))):
            pending = (instance.group(1), {})
            continue
        out.write(line)
    if pending is not None:
        raise SystemExit("netlist ends inside an instance")
    return replaced


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cells", nargs="+", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("netlist")
    args = parser.parse_args()
    cells = read_cells(args.cells)
    with open(args.netlist) as netlist, open(args.out, "w") as out:
        replaced = rewrite(netlist, cells, out)
    print(f"{args.netlist}: {replaced} cells rewritten, {len(cells)} cell functions")


if __name__ == "__main__":
    sys.exit(main())
