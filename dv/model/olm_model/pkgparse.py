import math
import re
from pathlib import Path

PKG = Path(__file__).resolve().parents[3] / "rtl" / "common" / "olm_pkg.sv"


def _clog2(value):
    return max(0, math.ceil(math.log2(value))) if value > 1 else 0


def _python(expr):
    """A SystemVerilog constant expression with conditional operators, in Python syntax."""
    text = ""
    index = 0
    while index < len(expr):
        if expr[index] == "(":
            depth, end = 1, index + 1
            while depth:
                depth += {"(": 1, ")": -1}.get(expr[end], 0)
                end += 1
            text += "(" + _python(expr[index + 1:end - 1]) + ")"
            index = end
        else:
            text += expr[index]
            index += 1

    # the parenthesized parts hold no conditional operator any more
    depth = 0
    question = None
    nested = 0
    for position, char in enumerate(text):
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth:
            continue
        if char == "?":
            if question is None:
                question = position
            else:
                nested += 1
        elif char == ":" and question is not None:
            if nested:
                nested -= 1
                continue
            condition = text[:question]
            chosen = text[question + 1:position]
            other = _python(text[position + 1:])
            return f"(({chosen}) if ({condition}) else ({other}))"
    return text


def _source(path):
    text = Path(path).read_text()
    # the block of default sizes kept for unconverted units is not part of any configuration
    legacy = re.search(r"^\s*//\s*LEGACY\b", text, re.M)
    if legacy:
        text = text[:legacy.start()]
    return re.sub(r"//[^\n]*", "", text)


def configuration(name, path=PKG):
    """Fields of one cfg_t localparam of olm_pkg, by its name (CFG_DEFAULT, CFG_REDUCED)."""
    text = _source(path)
    match = re.search(r"localparam\s+cfg_t\s+" + re.escape(name) + r"\s*=\s*'\{(.*?)\};", text, re.S)
    if not match:
        raise KeyError(f"olm_pkg has no configuration {name}")
    return {field: int(value) for field, value in re.findall(r"(\w+)\s*:\s*(\d+)", match.group(1))}


class Package:
    """Field names and widths of the packed types of olm_pkg at one configuration.

    The types of the olm_cfg class are evaluated with SZ = olm_sizes(cfg), and
    sizes holds that struct by field name.
    """

    def __init__(self, name="CFG_DEFAULT", path=PKG):
        text = _source(path)
        self.name = name
        self.cfg = configuration(name, path)
        self.params = {}
        self.types = {}
        self.sizes = {}

        # package parameters and types ahead of the sizes function
        function = re.search(r"\bfunction\b.*?\bendfunction\b", text, re.S)
        self._declarations(text[:function.start()])
        self._olm_sizes(function.group(0))

        # the class body at this configuration, then what follows it
        rest = text[function.end():]
        rest = re.sub(r"\bvirtual\s+class\b[^;]*?\)\s*;", "", rest, flags=re.S)
        rest = re.sub(r"localparam\s+sizes_t\s+SZ\s*=[^;]*;", "", rest)
        rest = re.sub(r"\bSZ\.(\w+)", lambda m: str(self.sizes[m.group(1)]), rest)
        self._declarations(rest)

    def _declarations(self, text):
        for match in re.finditer(
                r"localparam\s+(?:int\s+unsigned\s+|int\s+)?(\w+)\s*=\s*([^;]+);|"
                r"typedef\s+(struct\s+packed|enum\s+logic\s*(\[[^\]]*\])?)\s*\{(.*?)\}\s*(\w+)\s*;|"
                r"typedef\s+logic\s*((?:\[[^\]]*\]\s*)*)(\w+)\s*;|"
                r"typedef\s+(?!struct\b|enum\b|logic\b)(\w+)\s*((?:\[[^\]]*\]\s*)+)(\w+)\s*;",
                text, re.S):
            if match.group(1):
                self.params[match.group(1)] = self._eval(match.group(2))
            elif match.group(11):
                width = self.width(match.group(9))
                for dim in re.findall(r"\[[^\]]*\]", match.group(10)):
                    width *= self._range_width(dim)
                self.types[match.group(11)] = ("vector", width)
            elif match.group(8):
                width = 1
                for dim in re.findall(r"\[[^\]]*\]", match.group(7)):
                    width *= self._range_width(dim)
                self.types[match.group(8)] = ("vector", width)
            elif match.group(3).startswith("enum"):
                self.types[match.group(6)] = ("enum", self._range_width(match.group(4)))
            else:
                self.types[match.group(6)] = ("struct", self._fields(match.group(5)))

    def _olm_sizes(self, body):
        body = body[body.index(";") + 1:body.rindex("endfunction")]
        self._statements(body, {})

    def _statements(self, body, local):
        """Assignments to s and to local variables, and if-else blocks of them, in order."""
        position = 0
        branch = re.compile(r"\s*if\s*\((.*?)\)\s*begin\b(.*?)\bend\s*else\s*begin\b(.*?)\bend\b",
                            re.S)
        statement = re.compile(r"\s*([^;]*);", re.S)
        while position < len(body):
            match = branch.match(body, position)
            if match:
                taken = match.group(2) if self._value(match.group(1), local) else match.group(3)
                self._statements(taken, local)
                position = match.end()
                continue
            match = statement.match(body, position)
            if not match:
                break
            position = match.end()
            assignment = re.fullmatch(r"(s\.)?(\w+)\s*=\s*(.+)", match.group(1).strip(), re.S)
            if assignment:
                target = self.sizes if assignment.group(1) else local
                target[assignment.group(2)] = self._value(assignment.group(3), local)

    def _value(self, expr, local):
        expr = re.sub(r"\bcfg\.(\w+)", lambda m: str(self.cfg[m.group(1)]), expr)
        expr = re.sub(r"\bs\.(\w+)", lambda m: str(self.sizes[m.group(1)]), expr)
        for name, value in local.items():
            expr = re.sub(rf"\b{name}\b", str(value), expr)
        return self._eval(expr)

    def _eval(self, expr):
        expr = " ".join(expr.split())
        expr = re.sub(r"\$bits\(\s*(\w+)\s*\)", lambda m: str(self.width(m.group(1))), expr)
        expr = _python(expr.replace("$clog2", "_clog2").replace("/", "//"))
        return int(eval(expr, {"_clog2": _clog2}, dict(self.params)))

    def _range_width(self, text):
        if not text:
            return 1
        high, low = text.strip("[]").split(":")
        return self._eval(high) - self._eval(low) + 1

    def _fields(self, body):
        fields = []
        for decl in body.split(";"):
            decl = decl.strip()
            if not decl:
                continue
            match = re.match(r"(?:logic|bit)\s*(?:signed\s*)?((?:\[[^\]]*\]\s*)*)(\w+)$", decl)
            if match:
                width = 1
                for dim in re.findall(r"\[[^\]]*\]", match.group(1)):
                    width *= self._range_width(dim)
                fields.append((match.group(2), width))
                continue
            match = re.match(r"int\s+unsigned\s+(\w+)$", decl)
            if match:
                fields.append((match.group(1), 32))
                continue
            match = re.match(r"(\w+)\s*((?:\[[^\]]*\]\s*)*)(\w+)$", decl)
            if not match:
                raise ValueError(f"cannot parse field '{decl}'")
            width = self.width(match.group(1))
            for dim in re.findall(r"\[[^\]]*\]", match.group(2)):
                width *= self._range_width(dim)
            fields.append((match.group(3), width))
        return fields

    def width(self, name):
        kind, body = self.types[name]
        return sum(width for _, width in body) if kind == "struct" else body

    def fields(self, name):
        kind, body = self.types[name]
        if kind != "struct":
            raise KeyError(f"{name} is not a struct")
        return body
