#!/usr/bin/env python3
"""Write one-statement Verilog models of the standard cells from their Liberty functions."""

import argparse
import gzip
import re
import sys


BRACE = re.compile(r"[{}]")


def read_text(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def groups(text, kind):
    """Yield (argument, body) of every group of the given kind at any depth."""
    for match in re.finditer(r"\b%s\s*\(([^)]*)\)\s*\{" % kind, text):
        depth = 1
        for brace in BRACE.finditer(text, match.end()):
            depth += 1 if brace.group() == "{" else -1
            if depth == 0:
                break
        yield match.group(1).strip().strip('"'), text[match.end():brace.start()]


def top_level(body):
    """The body with every nested group removed."""
    out = []
    depth = 0
    start = 0
    for brace in BRACE.finditer(body):
        if depth == 0:
            out.append(body[start:brace.start()])
        depth += 1 if brace.group() == "{" else -1
        start = brace.end()
    out.append(body[start:])
    return "".join(out)


def attribute(body, name):
    match = re.search(r"\b%s\s*:\s*\"?([^\";]*)\"?\s*;" % name, top_level(body))
    return match.group(1).strip() if match else None


class Expression:
    """Liberty boolean expression to Verilog (! and ' invert, * & and a space AND, + and | OR, ^ XOR)"""

    def __init__(self, text):
        self.tokens = re.findall(r"[A-Za-z_][A-Za-z0-9_]*|[01]|[!'*&+|^()]", text)
        self.position = 0

    def peek(self):
        return self.tokens[self.position] if self.position < len(self.tokens) else None

    def take(self):
        token = self.peek()
        self.position += 1
        return token

    def parse(self):
        result = self.parse_or()
        if self.peek() is not None:
            raise ValueError("unparsed token %r" % self.peek())
        return result

    def parse_or(self):
        terms = [self.parse_xor()]
        while self.peek() in ("+", "|"):
            self.take()
            terms.append(self.parse_xor())
        return terms[0] if len(terms) == 1 else "(%s)" % " | ".join(terms)

    def parse_xor(self):
        terms = [self.parse_and()]
        while self.peek() == "^":
            self.take()
            terms.append(self.parse_and())
        return terms[0] if len(terms) == 1 else "(%s)" % " ^ ".join(terms)

    def parse_and(self):
        terms = [self.parse_unary()]
        while True:
            token = self.peek()
            if token in ("*", "&"):
                self.take()
            elif token is None or token in ("+", "|", "^", ")", "'"):
                break
            terms.append(self.parse_unary())
        return terms[0] if len(terms) == 1 else "(%s)" % " & ".join(terms)

    def parse_unary(self):
        token = self.take()
        if token == "!":
            result = "~%s" % self.parse_unary()
        elif token == "(":
            result = self.parse_or()
            if self.take() != ")":
                raise ValueError("missing )")
        elif token in ("0", "1"):
            result = "1'b" + token
        elif token and re.match(r"[A-Za-z_]", token):
            result = token
        else:
            raise ValueError("unexpected token %r" % token)
        while self.peek() == "'":
            self.take()
            result = "~%s" % result
        return result


def verilog(text):
    return Expression(text).parse()


def edge(text):
    """Event control of a clock or asynchronous pin expression (a pin or its inverse)."""
    match = re.fullmatch(r"\s*(!)?\s*\(?\s*([A-Za-z_]\w*)\s*\)?\s*", text)
    if not match:
        raise ValueError("unsupported edge expression %r" % text)
    return ("negedge " if match.group(1) else "posedge ") + match.group(2)


def storage(name, body, kind, functions):
    """Process of one ff or latch group, and the inverted variable where a function reads it."""
    state, inverse = [part.strip() for part in name.split(",")]
    clear = attribute(body, "clear")
    preset = attribute(body, "preset")
    lines = ["  reg %s;" % state]
    if any(re.search(r"\b%s\b" % inverse, function) for function in functions):
        lines.append("  wire %s = ~%s;" % (inverse, state))

    # Clear wins when clear_preset_var1 is not H, which covers the ASAP7 cells
    branches = []
    if preset and attribute(body, "clear_preset_var1") == "H":
        branches.append((preset, "1'b1"))
        if clear:
            branches.append((clear, "1'b0"))
    else:
        if clear:
            branches.append((clear, "1'b0"))
        if preset:
            branches.append((preset, "1'b1"))

    if kind == "ff":
        events = [edge(attribute(body, "clocked_on"))] + [edge(condition) for condition, _ in branches]
        lines.append("  always @(%s)" % " or ".join(events))
        value = verilog(attribute(body, "next_state"))
        assign = "<="
    else:
        lines.append("  always @*")
        value = verilog(attribute(body, "data_in"))
        branches.append((attribute(body, "enable"), value))
        value = None
        assign = "="

    keyword = "if"
    for condition, result in branches:
        lines.append("    %s (%s) %s %s %s;" % (keyword, verilog(condition), state, assign, result))
        keyword = "else if"
    if value is not None:
        lines.append("    %s%s %s %s;" % ("else " if branches else "", state, assign, value))
    return lines


def model(name, body):
    pins = []
    for pin, pin_body in groups(body, "pin"):
        pins.append((pin, attribute(pin_body, "direction"), attribute(pin_body, "function")))
    outputs = [pin for pin in pins if pin[1] == "output"]
    if "statetable" in body or not outputs or any(function is None for _, _, function in outputs):
        return None

    lines = ["module %s (%s);" % (name, ", ".join(pin for pin, _, _ in pins))]
    for pin, direction, _ in pins:
        if direction in ("input", "output"):
            lines.append("  %s %s;" % (direction, pin))
    for kind in ("ff", "latch"):
        for variables, group_body in groups(body, kind):
            lines += storage(variables, group_body, kind, [function for _, _, function in outputs])
    for pin, _, function in outputs:
        lines.append("  assign %s = %s;" % (pin, verilog(function)))
    lines.append("endmodule")
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("liberty", nargs="+")
    arguments = parser.parse_args()

    print("// Generated by dv/gate/cells.py from %s" %
          " ".join(path.rsplit("/", 1)[-1] for path in arguments.liberty))
    written = set()
    skipped = []
    for path in arguments.liberty:
        for name, body in groups(read_text(path), "cell"):
            if name in written:
                continue
            text = model(name, body)
            if text is None:
                skipped.append(name)
                continue
            written.add(name)
            print()
            print(text)
    print("cells.py: %d models, left out: %s" % (len(written), " ".join(skipped) or "none"), file=sys.stderr)


if __name__ == "__main__":
    main()
