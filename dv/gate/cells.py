#!/usr/bin/env python3
# ============================================================================
# cells.py : netlist cells rewritten as Liberty logic
# ============================================================================

import argparse
import re
import sys

OPERATORS = {"!": "~", "*": "&", "+": "|", "^": "^"}


def parse_cells(text):
    """Cell name -> {'pins': [(name, direction, function)], 'ff': {...} or None}."""
    cells = {}
    for match in re.finditer(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", text, re.M):
        name = match.group(1)
        depth = 1
        position = match.end()
        while depth and position < len(text):
            if text[position] == "{":
                depth += 1
            elif text[position] == "}":
                depth -= 1
            position += 1
        body = text[match.end():position]
        cells[name] = parse_body(body)
    return cells


def group_bodies(body, kind):
    """Yields (arguments, text) of every top-level group of one kind in a body."""
    for match in re.finditer(r"\b" + kind + r"\s*\(([^)]*)\)\s*\{", body):
        depth = 1
        position = match.end()
        while depth and position < len(body):
            if body[position] == "{":
                depth += 1
            elif body[position] == "}":
                depth -= 1
            position += 1
        yield match.group(1), body[match.end():position]


def attribute(text, key):
    match = re.search(r"\b" + key + r"\s*:\s*\"?([^\";]*)\"?\s*;", text)
    return match.group(1).strip() if match else None


def parse_body(body):
    pins = []
    for arguments, text in group_bodies(body, "pin"):
        pins.append((arguments.strip().strip('"'), attribute(text, "direction"),
                     attribute(text, "function")))
    flops = list(group_bodies(body, "ff"))
    latches = list(group_bodies(body, "latch"))
    ff = None
    if flops:
        arguments, text = flops[0]
        states = [part.strip().strip('"') for part in arguments.split(",")]
        ff = {
            "states": states,
            "clocked_on": attribute(text, "clocked_on"),
            "next_state": attribute(text, "next_state"),
            "clear": attribute(text, "clear"),
            "preset": attribute(text, "preset"),
        }
    return {"pins": pins, "ff": ff, "latch": bool(latches)}


def expression(function):
    tokens = re.findall(r"\w+|[!*+^()]|\S", function.replace(" ", ""))
    out = []
    for token in tokens:
        if token in OPERATORS:
            out.append(OPERATORS[token])
        elif token == "0":
            out.append("1'b0")
        elif token == "1":
            out.append("1'b1")
        elif re.fullmatch(r"\w+", token) or token in "()":
            out.append(token)
        else:
            raise ValueError(f"unknown token {token!r} in {function!r}")
    return " ".join(out).replace("( ", "(").replace(" )", ")").replace("~ ", "~")


def control(text):
    """Polarity and pin of an asynchronous clear or preset ('!RESET_B' is active low)."""
    match = re.fullmatch(r"(!?)\(?(\w+)\)?", text.replace(" ", ""))
    if not match:
        raise ValueError(f"asynchronous control {text!r} is not a single pin")
    return match.group(1), match.group(2)


def substitute(function, pins):
    """The Verilog expression of a Liberty function over the nets on its pins."""
    def net(match):
        if match.group(0) not in pins:
            raise ValueError(f"pin {match.group(0)} of {function!r} is not connected")
        return f"({pins[match.group(0)]} )"
    return re.sub(r"(?<!')\b[A-Za-z_]\w*\b", net, expression(function))


def flatten(netlist, cells, out):
    """Rewrites every standard cell of a netlist as an assignment or a flip-flop
    process, so the simulator reads no cell instances at all."""
    instance = re.compile(r"^\s*(sg13g2_\w+)\s+(\S+)\s*\($")
    pin = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
    counts = {}
    flops = 0

    # Flip-flops whose clear or preset is tied inactive get no asynchronous branch
    with open(netlist) as source:
        ties = re.findall(r"sg13g2_tie\w+\s+\S+\s*\(\s*\.L_(HI|LO)\(([^)]*)\)", source.read())
    inactive = {"!": set(net.strip() for level, net in ties if level == "HI"),
                "": set(net.strip() for level, net in ties if level == "LO")}

    with open(netlist) as source, open(out, "w") as sink:
        lines = iter(source)
        for line in lines:
            match = instance.match(line)
            if not match:
                sink.write(line)
                continue
            name = match.group(1)
            pins = {}
            for body in lines:
                if re.match(r"^\s*\);", body):
                    break
                connection = pin.match(body)
                if not connection:
                    raise ValueError(f"{name} {match.group(2)}: unparsed line {body.strip()!r}")
                pins[connection.group(1)] = connection.group(2)
            if name not in cells:
                raise ValueError(f"{name} is not in the Liberty file")
            cell = cells[name]
            if cell["latch"]:
                raise ValueError(f"{name}: latch cells are not modelled")
            counts[name] = counts.get(name, 0) + 1
            outputs = [(p, f) for p, d, f in cell["pins"] if d == "output"]
            ff = cell["ff"]
            if ff:
                state = f"gate_state_{flops}"
                flops += 1
                events = [f"posedge ({pins[ff['clocked_on'].strip()]} )"]
                branches = []
                for key, value in (("clear", "1'b0"), ("preset", "1'b1")):
                    if ff[key]:
                        polarity, pin_name = control(ff[key])
                        if pins[pin_name].strip() in inactive[polarity]:
                            continue
                        events.append(f"{'negedge' if polarity else 'posedge'} ({pins[pin_name]} )")
                        branches.append((f"{polarity}({pins[pin_name]} )", value))
                sink.write(f"  reg {state};\n")
                sink.write(f"  always @({' or '.join(events)})\n")
                keyword = "if"
                for condition, value in branches:
                    sink.write(f"    {keyword} ({condition}) {state} <= {value};\n")
                    keyword = "else if"
                data = substitute(ff["next_state"], pins)
                sink.write(f"    {'else ' if branches else ''}{state} <= {data};\n")
                local = dict(pins)
                local[ff["states"][0]] = state
                if len(ff["states"]) > 1:
                    local[ff["states"][1]] = f"~{state}"
                for output, function in outputs:
                    if output in pins:
                        sink.write(f"  assign {pins[output]} = {substitute(function, local)};\n")
            else:
                for output, function in outputs:
                    if output in pins:
                        sink.write(f"  assign {pins[output]} = {substitute(function, pins)};\n")
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--liberty", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.liberty) as handle:
        cells = parse_cells(handle.read())
    try:
        counts = flatten(args.netlist, cells, args.out)
    except (KeyError, ValueError) as error:
        sys.exit(f"cells.py: {error}")
    if not counts:
        sys.exit(f"cells.py: no standard cells found in {args.netlist}")
    print(f"cells.py: {sum(counts.values())} cells of {len(counts)} types written as logic to {args.out}")


if __name__ == "__main__":
    main()
