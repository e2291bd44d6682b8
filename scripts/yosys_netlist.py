"""Reader of the Verilog netlists that Yosys writes, for the synthesis and gate-level scripts."""

import re

IDENT = r"(?:\\\S+|[A-Za-z_][\w$]*)"
KEYWORDS = {"module", "macromodule", "endmodule", "input", "output", "inout", "wire", "reg",
            "assign", "always", "initial", "parameter", "localparam", "supply0", "supply1"}

MODULE = re.compile(r"^\s*(?:macro)?module\s+(" + IDENT + r")")
ENDMODULE = re.compile(r"^\s*endmodule\b")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:(?:wire|reg)\s+)?(?:signed\s+)?"
                  r"(?:\[(-?\d+):(-?\d+)\]\s*)?(" + IDENT + r")\s*;\s*$")
# Yosys names a flop after its output wire and gives its own name in a comment
NAME_COMMENT = r"(?:/\*.*?\*/\s*)?"
INSTANCE = re.compile(r"^\s*(" + IDENT + r")\s+(" + IDENT + r")\s*" + NAME_COMMENT + r"\(\s*$")
PARAMETERS = re.compile(r"^\s*(" + IDENT + r")\s+#\(\s*$")
PARAMETERS_END = re.compile(r"^\s*\)\s+(" + IDENT + r")\s*" + NAME_COMMENT + r"\(\s*$")
CONNECTION = re.compile(r"^\s*\.(" + IDENT + r")\s*\((.*)\)\s*,?\s*$")
ASSIGN = re.compile(r"^\s*assign\s+((?:\\\S+\s|[^=\\])+?)\s*=\s*((?:\\\S+\s|[^;\\])*?)\s*;\s*$")
ATTRIBUTE = re.compile(r"\s*\(\*.*\*\)\s*")
DECLARATION = re.compile(r"^\s*(?:wire|reg)\s.*;\s*$")
COMMENT = re.compile(r"\s*(?://.*|/\*.*\*/)?\s*")
BLOCK = re.compile(r"^(\s*)(always(?:_ff|_comb|_latch)?|initial|function)\b")
LITERAL = re.compile(r"(\d+)'s?([bodh])([0-9a-fxz_?]+)", re.IGNORECASE)
UNKNOWN = re.compile(r"'s?[bodh][0-9a-fxz_?]*x", re.IGNORECASE)

DIGIT_BITS = {"b": 1, "o": 3, "h": 4}


class NetlistError(Exception):
    pass


class Line:
    """A line that is none of the statements below: a declaration, a comment or a blank line."""

    __slots__ = ("number", "lines")

    def __init__(self, number, lines):
        self.number = number
        self.lines = lines


class Attribute(Line):
    __slots__ = ()


class ModuleLine(Line):
    __slots__ = ("name",)

    def __init__(self, number, lines, name):
        super().__init__(number, lines)
        self.name = name


class Module(ModuleLine):
    """The module header, with the lines of its port list."""

    __slots__ = ()


class EndModule(ModuleLine):
    __slots__ = ()


class Port(Line):
    __slots__ = ("direction", "name", "width")

    def __init__(self, number, lines, direction, name, width):
        super().__init__(number, lines)
        self.direction = direction
        self.name = name
        self.width = width


class Assign(Line):
    """Both sides as written, escaped names with their backslash."""

    __slots__ = ("left", "right")

    def __init__(self, number, lines, left, right):
        super().__init__(number, lines)
        self.left = left
        self.right = right


class Block(Line):
    """An always, initial or function block of a word-level netlist, kept as written."""

    __slots__ = ()


class Instance(Line):
    """A cell or module instance. Pins map to their connection as written, and parameters is
    None for an instance without a parameter list."""

    __slots__ = ("cell", "name", "pins", "parameters")

    def __init__(self, number, lines, cell, name, parameters=None):
        super().__init__(number, lines)
        self.cell = cell
        self.name = name
        self.pins = {}
        self.parameters = parameters


def bare(name):
    """Identifier without the escape of Verilog, RTLIL or VCD."""
    name = name.strip()
    return name[1:].strip() if name.startswith("\\") else name


def escape(name):
    """Identifier as written in Verilog, escaped where it is no plain identifier."""
    return name if re.fullmatch(r"[A-Za-z_][\w$]*", name) else f"\\{name} "


def term(text):
    """Bare name or literal when the text is a single one, such as the side of an assign, else
    None."""
    text = text.strip()
    return bare(text) if text and len(text.split()) == 1 else None


def constant(text):
    """Bits of a sized literal, most significant first, or None when the text is no literal.
    A top digit of x or z fills the width, as in Verilog."""
    found = LITERAL.fullmatch(text.strip())
    if not found:
        return None
    width = int(found.group(1))
    base = found.group(2).lower()
    digits = found.group(3).lower().replace("_", "").replace("?", "z")
    if not digits:
        return None
    if base == "d":
        if digits in ("x", "z"):
            bits = digits
        elif digits.isdigit():
            bits = format(int(digits), "b")
        else:
            return None
    else:
        size = DIGIT_BITS[base]
        bits = ""
        for digit in digits:
            if digit in "xz":
                bits += digit * size
            elif int(digit, 16) < 2**size:
                bits += format(int(digit, 16), f"0{size}b")
            else:
                return None
    fill = bits[0] if bits[0] in "xz" else "0"
    return bits.rjust(width, fill)[-width:]


def has_unknown(line):
    """Whether a literal on the line has an X digit."""
    # Most lines hold no literal, and the substring test is far cheaper than the search
    return "'" in line and UNKNOWN.search(line) is not None


def code(line):
    """A line without its comment and the white space around it."""
    return line.split("//", 1)[0].strip()


def read(path):
    """Statements of a netlist file in order, each with its line number and lines. Every line of
    the file is in exactly one statement, so a writer can copy the ones it does not change. A line
    that is none of the statements that Yosys writes, a line inside an instance that is no
    connection, a block that does not close and a file that ends inside a statement or a module
    raise NetlistError."""
    module = None
    header = None
    instance = None
    block = None
    closer = None
    indent = 0
    with open(path, encoding="utf-8", errors="replace") as text:
        for number, line in enumerate(text, 1):

            # Rest of a module header, Yosys breaks the port list every 20 ports
            if header is not None:
                header.lines.append(line)
                if code(line).endswith(";"):
                    yield header
                    header = None
                continue

            # Parameters, connections and end of an open instance
            if instance is not None:
                instance.lines.append(line)
                if instance.name is None:
                    found = PARAMETERS_END.match(line)
                    if found:
                        instance.name = bare(found.group(1))
                        continue
                elif line.strip() == ");":
                    yield instance
                    instance = None
                    continue
                found = CONNECTION.match(line)
                if not found:
                    raise NetlistError(f"{path}:{number}: cannot read {line.strip()} in the "
                                       f"{instance.cell} instance")
                values = instance.parameters if instance.name is None else instance.pins
                values[bare(found.group(1))] = found.group(2).strip()
                continue

            # Body of a block, the lines indented deeper than its first and then its closer
            if block is not None:
                depth = len(line) - len(line.lstrip())
                if line.strip() and depth > indent:
                    block.lines.append(line)
                    continue
                if closer is not None:
                    if depth != indent or line.strip() != closer:
                        raise NetlistError(f"{path}:{number}: the block of line {block.number} "
                                           f"ends without {closer}")
                    block.lines.append(line)
                    yield block
                    block = None
                    continue
                if len(block.lines) == 1 and not code(block.lines[0]).endswith(";"):
                    raise NetlistError(f"{path}:{block.number}: the block has no statement")
                yield block
                block = None

            found = MODULE.match(line)
            if found:
                if module is not None:
                    raise NetlistError(f"{path}:{number}: module {bare(found.group(1))} starts "
                                       f"inside module {module}")
                module = bare(found.group(1))
                header = Module(number, [line], module)
                if code(line).endswith(";"):
                    yield header
                    header = None
                continue
            if ATTRIBUTE.fullmatch(line):
                yield Attribute(number, [line])
                continue
            if module is None:
                if not COMMENT.fullmatch(line):
                    raise NetlistError(f"{path}:{number}: cannot read {line.strip()} outside a "
                                       "module")
                yield Line(number, [line])
                continue

            # Statements of a module body, most of them wires
            if DECLARATION.match(line):
                yield Line(number, [line])
                continue
            if ENDMODULE.match(line):
                yield EndModule(number, [line], module)
                module = None
                continue
            found = PORT.match(line)
            if found:
                direction, high, low, name = found.groups()
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                yield Port(number, [line], direction, bare(name), width)
                continue
            found = ASSIGN.match(line)
            if found:
                yield Assign(number, [line], found.group(1).strip(), found.group(2).strip())
                continue
            found = BLOCK.match(line)
            if found:
                indent = len(found.group(1))
                block = Block(number, [line])
                closer = ("endfunction" if found.group(2) == "function" else
                          "end" if code(line).endswith("begin") else None)
                continue
            found = PARAMETERS.match(line)
            if found and found.group(1) not in KEYWORDS:
                instance = Instance(number, [line], bare(found.group(1)), None, {})
                continue
            found = INSTANCE.match(line)
            if found and found.group(1) not in KEYWORDS:
                instance = Instance(number, [line], bare(found.group(1)), bare(found.group(2)))
                continue
            if not COMMENT.fullmatch(line):
                raise NetlistError(f"{path}:{number}: cannot read {line.strip()} in module "
                                   f"{module}")
            yield Line(number, [line])
    if block is not None:
        raise NetlistError(f"{path} ends inside the block of line {block.number}")
    if header is not None:
        raise NetlistError(f"{path} ends inside the header of module {header.name}")
    if instance is not None:
        raise NetlistError(f"{path} ends inside the {instance.cell} instance of line "
                           f"{instance.number}")
    if module is not None:
        raise NetlistError(f"{path}: module {module} has no endmodule")
