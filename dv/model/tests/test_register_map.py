import ast
import json
import os
import re
import shutil
import subprocess
from dataclasses import dataclass, field
from pathlib import Path

import pytest

# The sources are read from the work tree, or from the copy named by
# VY_REGMAP_ROOT, which is how a planted difference is shown to be caught.
ROOT = Path(os.environ.get("VY_REGMAP_ROOT", Path(__file__).resolve().parents[3]))
DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "vy_l1t_regs.h"
REG_PKG = ROOT / "rtl" / "pkg" / "vy_reg_pkg.sv"
BASE_PKG = ROOT / "rtl" / "pkg" / "vy_pkg.sv"
APB = ROOT / "rtl" / "ctrl" / "vy_ctrl_apb.sv"
CTRL = ROOT / "rtl" / "ctrl" / "vy_ctrl.sv"

GCC_FLAGS = ["-std=c99", "-Wall", "-Wextra", "-Werror", "-fsyntax-only"]

ID_BLOCK = 0x5659  # "VY"
ID_VERSION = (1, 4)


class ParseError(Exception):
    pass


@dataclass
class Field:
    name: str  # empty for the single value field of a register
    lsb: int
    width: int


@dataclass
class Reg:
    name: str
    base: int
    strides: list  # [(index name, stride)], outermost first
    access: str = None
    reset: object = None  # int, callable of the indices, or None when not fixed
    fields: list = field(default_factory=list)
    counts: dict = field(default_factory=dict)  # index name -> number of values
    line: int = 0


def bits_of(lsb, width):
    return ((1 << width) - 1) << lsb


def contiguous(mask):
    if mask == 0:
        raise ParseError("empty bit mask")
    lsb = (mask & -mask).bit_length() - 1
    width = (mask >> lsb).bit_length()
    if (mask >> lsb) != (1 << width) - 1:
        raise ParseError(f"bit mask 0x{mask:X} is not contiguous")
    return lsb, width


def bit_range(text):
    m = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not m:
        raise ParseError(f"not a bit range: {text!r}")
    high = int(m.group(1))
    low = int(m.group(2)) if m.group(2) is not None else high
    if low > high:
        raise ParseError(f"bit range {text!r} runs backwards")
    return low, high - low + 1


def linear_offset(text, indices):
    """'0x0400 + 0x20 * lane + 4 * kind' as (base, [(index, stride)])."""
    terms = [t.strip() for t in text.split("+")]
    m = re.fullmatch(r"0x[0-9A-Fa-f]+", terms[0])
    if not m:
        raise ParseError(f"offset {text!r} does not start with a hex base")
    base = int(terms[0], 16)
    strides = []
    for term in terms[1:]:
        m = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)\s*\*?\s*([a-z]\w*)", term)
        if not m:
            raise ParseError(f"offset term {term!r} of {text!r}")
        strides.append((m.group(2), int(m.group(1), 0)))
    if indices is not None and [s[0] for s in strides] != list(indices):
        raise ParseError(f"offset {text!r} does not use the indices {indices}")
    return base, strides


# INTERFACE NOTE

def rst_blocks(lines, first, last):
    """Tables and paragraphs of lines[first:last], each with its subsection."""
    border = re.compile(r"=+( +=+)+")
    blocks = []
    subsection = None
    i = first
    while i < last:
        line = lines[i]
        if i + 1 < last and re.fullmatch(r"~+", lines[i + 1]) and line.strip():
            if len(lines[i + 1]) != len(line):
                raise ParseError(f"line {i + 1}: underline length of {line!r}")
            subsection = line
            i += 2
            continue
        if border.fullmatch(line):
            table, i = rst_table(lines, i, last)
            blocks.append(("table", subsection, table))
            continue
        if line.strip():
            start = i
            text = []
            while i < last and lines[i].strip() and not border.fullmatch(lines[i]):
                if re.match(r"\s*(\+[-=]|\||=+\s*$|\.\. [\w-]*table::)", lines[i]):
                    raise ParseError(f"line {i + 1}: table in a form not understood")
                text.append(lines[i].strip())
                i += 1
            blocks.append(("para", subsection, (start + 1, " ".join(text))))
            continue
        i += 1
    return blocks


def rst_table(lines, i, last):
    spans = [(m.start(), m.end()) for m in re.finditer(r"=+", lines[i])]
    top = i

    def cells(n):
        line = lines[n]
        for (_, end), (start, _) in zip(spans, spans[1:]):
            if line[end:start].strip():
                raise ParseError(f"line {n + 1}: text crosses a column border: {line!r}")
        out = [line[s:e].strip() for s, e in spans[:-1]]
        out.append(line[spans[-1][0]:].strip())
        return out

    i += 1
    header = []
    while i < last and lines[i] != lines[top]:
        header.append(cells(i))
        i += 1
    if i >= last or len(header) != 1:
        raise ParseError(f"line {top + 1}: table header not closed after one line")
    i += 1
    rows = []
    while i < last and lines[i] != lines[top]:
        if not lines[i].strip():
            raise ParseError(f"line {i + 1}: blank line inside a table")
        c = cells(i)
        if c[0]:
            rows.append([i + 1, c])
        elif rows:
            rows[-1][1] = [(a + " " + b).strip() for a, b in zip(rows[-1][1], c)]
        else:
            raise ParseError(f"line {i + 1}: continuation without a row")
        i += 1
    if i >= last:
        raise ParseError(f"line {top + 1}: table not closed")
    return {"header": tuple(header[0]), "rows": rows, "line": top + 1}, i + 1


def split_items(text):
    return [t for t in re.split(r",\s+(?=\d+(?::\d+)?(?:\s|$))", text) if t]


def doc_fields(text, where):
    fields = []
    for item in split_items(text):
        m = re.fullmatch(r"(\d+(?::\d+)?)(?:\s+(.*))?", item)
        if not m:
            raise ParseError(f"{where}: field {item!r}")
        lsb, width = bit_range(m.group(1))
        rest = m.group(2) or ""
        named = re.fullmatch(r"``([A-Z][A-Z0-9_]*)``(?:\s+\([^()]*\))?", rest)
        if named:
            fields.append(Field(named.group(1), lsb, width))
        elif rest.startswith("``"):
            raise ParseError(f"{where}: field {item!r} names a field in a form not understood")
        else:
            fields.append(Field("", lsb, width))
    return fields


def doc_reset(text, where):
    if re.fullmatch(r"0x[0-9A-F]{8}", text):
        return int(text, 16)
    if text in ("see fields", "none", "see below"):
        return None
    raise ParseError(f"{where}: reset {text!r}")


def register_name(text, where):
    m = re.fullmatch(r"``([A-Z][A-Z0-9_]*)((?:\[[a-z]\w*\])*)``", text)
    if not m:
        raise ParseError(f"{where}: register name {text!r}")
    return m.group(1), re.findall(r"\[(\w+)\]", m.group(2))


def index_ranges(text):
    ranges = {}
    for m in re.finditer(r"(?:``)?(\w+)(?:``)?(?:\s+and\s+(?:``)?(\w+)(?:``)?)?\s+(?:is\s+)?0 to (\d+)",
                         text):
        for name in (m.group(1), m.group(2)):
            if name:
                ranges[name.lower()] = int(m.group(3)) + 1
    return ranges


class DocMap:
    """Register tables of the interface note, section APB registers."""

    def __init__(self, path):
        self.lines = path.read_text().splitlines()
        self.regs = {}
        self.windows = {}
        self.enums = {}
        self.ranges = []  # (lo, hi, line)
        self.global_bucket = None
        self.read()

    def section(self, title):
        for i, line in enumerate(self.lines[:-1]):
            if line == title and re.fullmatch(r"-+", self.lines[i + 1]):
                for j in range(i + 2, len(self.lines) - 1):
                    if self.lines[j] and re.fullmatch(r"-+", self.lines[j + 1]) \
                            and len(self.lines[j + 1]) == len(self.lines[j]):
                        return i + 2, j
                return i + 2, len(self.lines)
        raise ParseError(f"no section {title!r}")

    def add(self, reg):
        if reg.name in self.regs:
            raise ParseError(f"line {reg.line}: {reg.name} listed twice")
        self.regs[reg.name] = reg

    def read(self):
        first, last = self.section("APB registers")
        blocks = rst_blocks(self.lines, first, last)
        paragraphs = {}
        for kind, sub, body in blocks:
            if kind == "para":
                paragraphs.setdefault(sub, []).append(body)
        ranges = {"Counters": {}, "Staging settings": {}, "Table windows": {}}
        for sub, paras in paragraphs.items():
            for _, text in paras:
                if re.match(r"(Row|Lane) is 0 to", text) and sub in ranges:
                    ranges[sub].update(index_ranges(text.split(".")[0]))
        # A sentence "In ``A[c]`` and ``B[c]``, ``c`` is 0 to N." gives the
        # range of an index letter for those registers alone.
        self.reg_ranges = {}
        for sub, paras in paragraphs.items():
            for _, text in paras:
                for m in re.finditer(r"In ((?:``[A-Z][A-Z0-9_]*\[\w+\]``(?:, | and )?)+), ``(\w+)`` "
                                     r"is 0 to (\d+)\.", text):
                    for name in re.findall(r"``([A-Z][A-Z0-9_]*)\[", m.group(1)):
                        self.reg_ranges[(name, m.group(2))] = int(m.group(3)) + 1
        # The counters take the item range of the staging section (i 0 to 31).
        if "i" in ranges["Staging settings"]:
            ranges["Counters"].setdefault("item", ranges["Staging settings"]["i"])

        self.counter_widths = None
        for _, text in paragraphs.get("Counters", []):
            m = re.search(r"Lane counters are (\d+) bits.*the others are (\d+) bits", text)
            if m:
                self.counter_widths = int(m.group(1)), int(m.group(2))
        if self.counter_widths is None:
            raise ParseError("Counters: no sentence gives the counter widths")
        if not any(t.startswith("Counters are read-only") for _, t in paragraphs.get("Counters", [])):
            raise ParseError("Counters: no sentence gives their access")

        calib = None
        for _, text in paragraphs.get("Staging settings", []):
            m = re.search(r"``CALIB_BIN\[row\]`` is ``floor\((?:(\d+) \* )?row / (\d+)\)``", text)
            if m:
                calib = int(m.group(1) or 1), int(m.group(2))
            m = re.search(r"\(bucket (\d+) is the global bucket\)", text)
            if m:
                self.global_bucket = int(m.group(1))
        if self.global_bucket is None:
            raise ParseError("Staging settings: the global bucket is not named")

        pending_fields = None
        name_pattern = r"``[A-Z][A-Z0-9_]*(?:\[\w+\])*``"
        for kind, sub, body in blocks:
            if kind == "para":
                # "``A[i]`` fields:" or "``A[c]`` and ``B[c]`` fields:" for one shared layout
                m = re.fullmatch(rf"({name_pattern}(?:(?:, | and ){name_pattern})*) fields:", body[1])
                pending_fields = re.findall(r"``([A-Z][A-Z0-9_]*)", m.group(1)) if m else None
                continue
            header, rows = body["header"], body["rows"]
            if header == ("range", "content"):
                for line, (rng, content) in rows:
                    m = re.fullmatch(r"(0x[0-9A-F]{4}) to (0x[0-9A-F]{4})", rng)
                    if not m or not content:
                        raise ParseError(f"line {line}: address range {rng!r}")
                    self.ranges.append((int(m.group(1), 16), int(m.group(2), 16), line))
            elif header == ("offset", "name", "access", "reset", "fields"):
                for line, (offset, name, access, reset, text) in rows:
                    where = f"line {line}"
                    name, indices = register_name(name, where)
                    base, strides = linear_offset(offset, indices)
                    if access not in ("RO", "RW", "W1P", "RW1"):
                        raise ParseError(f"{where}: access {access!r}")
                    self.add(Reg(name, base, strides, access, doc_reset(reset, where),
                                 doc_fields(text, where), line=line))
            elif header == ("offset", "name", "counts"):
                for line, (offset, name, counts) in rows:
                    where = f"line {line}"
                    name, indices = register_name(name, where)
                    base, strides = linear_offset(offset, indices)
                    width = self.counter_widths[0 if name == "LANE_ERR" else 1]
                    reg = Reg(name, base, strides, "RO", 0, [Field("", 0, width)], line=line)
                    reg.counts = {i: ranges["Counters"].get(i) for i in indices}
                    m = re.search(r"\b(" + "|".join(indices or ["-"]) + r") (0 .*)$", counts)
                    if m:
                        values = []
                        for n, item in enumerate(re.split(r",\s+(?=\d+\s)", m.group(2))):
                            e = re.fullmatch(r"(\d+) ([a-z][a-z ]*)", item)
                            if not e or int(e.group(1)) != n:
                                raise ParseError(f"{where}: {m.group(1)} value {item!r}")
                            values.append(e.group(2))
                        self.enums[(name, m.group(1))] = values
                        if reg.counts[m.group(1)] not in (None, len(values)):
                            raise ParseError(f"{where}: {m.group(1)} range and list differ")
                        reg.counts[m.group(1)] = len(values)
                    elif re.search(r"\b\d+\b", counts):
                        raise ParseError(f"{where}: numbers in {counts!r} not understood")
                    self.add(reg)
            elif header == ("counters", "figures of the event", "phases"):
                pass  # counter timing, no register in it
            elif header == ("offset", "name", "reset", "fields"):
                for line, (offset, name, reset, text) in rows:
                    where = f"line {line}"
                    name, indices = register_name(name, where)
                    base, strides = linear_offset(offset, indices)
                    value = doc_reset(reset, where)
                    if name == "CALIB_BIN" and reset == "see below":
                        if calib is None:
                            raise ParseError(f"{where}: reset of CALIB_BIN not given")
                        value = (lambda k, d: lambda row: (k * row) // d)(*calib)
                    elif value is None:
                        raise ParseError(f"{where}: staging register without a reset value")
                    fields = None if text == "see below" else doc_fields(text, where)
                    reg = Reg(name, base, strides, "RW", value, fields, line=line)
                    reg.counts = {i: self.reg_ranges.get((name, i), ranges["Staging settings"].get(i))
                                  for i in indices}
                    self.add(reg)
            elif header == ("bits", "name", "meaning"):
                if not pending_fields or any(n not in self.regs or self.regs[n].fields is not None
                                             for n in pending_fields):
                    raise ParseError(f"line {body['line']}: field table of no register")
                for target in pending_fields:
                    fields = []
                    for line, (bits, name, _) in rows:
                        m = re.fullmatch(r"``([A-Z][A-Z0-9_]*)``", name)
                        if not m:
                            raise ParseError(f"line {line}: field name {name!r}")
                        fields.append(Field(m.group(1), *bit_range(bits)))
                    self.regs[target].fields = fields
                pending_fields = None
            elif header == ("window", "offset of entry", "access", "data"):
                for line, (window, offset, access, data) in rows:
                    self.read_window(line, window, offset, access, data,
                                     ranges["Table windows"])
            else:
                raise ParseError(f"line {body['line']}: table {header} not understood")

        for reg in self.regs.values():
            if reg.fields is None:
                raise ParseError(f"line {reg.line}: {reg.name} has no field table")
            for index, count in reg.counts.items():
                if count is None:
                    raise ParseError(f"line {reg.line}: range of {index} of {reg.name} not given")

    def read_window(self, line, window, offset, access, data, ranges):
        where = f"line {line}"
        base, strides = linear_offset(offset, None)
        if access not in ("RO", "RW"):
            raise ParseError(f"{where}: access {access!r}")
        counts = {}
        entries = {}
        m = re.fullmatch(r"mask bits ``32w`` to ``32w \+ 31`` of the row, w 0 to (\d+) "
                         r"\(word \1 holds phi (\d+) to (\d+) in bits (\d+:\d+)\)", data)
        if m:
            counts["w"] = int(m.group(1)) + 1
            entries[""] = [Field("", 0, 32)]
            entries["last"] = [Field("", *bit_range(m.group(4)))]
            first, final = int(m.group(2)), int(m.group(3))
            if first != 32 * (counts["w"] - 1) or final != ranges.get("phi", 0) - 1 \
                    or entries["last"][0].width != final - first + 1:
                raise ParseError(f"{where}: last mask word does not hold the last phi")
        else:
            for item in data.split(", "):
                e = re.fullmatch(r"(?:(k) = (\d+) )?([a-z][a-z -]*?)(?: bit)? in (\d+(?::\d+)?)", item)
                if not e:
                    raise ParseError(f"{where}: window data {item!r}")
                key = e.group(2) or ""
                entries.setdefault(key, []).append(Field(e.group(3), *bit_range(e.group(4))))
        names = [s[0] for s in strides]
        for name in names:
            if name not in counts:
                counts[name] = ranges.get(name)
        if "k" in names:
            if [s for s in strides if s[0] == "k"] != [("k", 4)] or sorted(entries) != ["0", "1"]:
                raise ParseError(f"{where}: window words of k")
            counts["k"] = len(entries)
        for name, count in counts.items():
            if count is None:
                raise ParseError(f"{where}: range of {name} not given")
        self.windows[window] = {"base": base, "strides": strides, "access": access,
                                "counts": counts, "entries": entries, "line": line}


# C HEADER

def c_eval(text, values):
    python = re.sub(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU]\b", r"\1", text)
    try:
        tree = ast.parse(python.replace("/", "//"), mode="eval")
    except SyntaxError:
        raise ParseError(f"C expression {text!r} not understood") from None

    def ev(node):
        if isinstance(node, ast.Expression):
            return ev(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id in values:
            return values[node.id]
        if isinstance(node, ast.BinOp):
            a, b = ev(node.left), ev(node.right)
            ops = {ast.Add: lambda: a + b, ast.Sub: lambda: a - b, ast.Mult: lambda: a * b,
                   ast.FloorDiv: lambda: a // b, ast.LShift: lambda: a << b,
                   ast.RShift: lambda: a >> b, ast.BitAnd: lambda: a & b,
                   ast.BitOr: lambda: a | b}
            if type(node.op) in ops and b >= 0 and not (isinstance(node.op, (ast.LShift, ast.RShift))
                                                        and b > 31):
                return ops[type(node.op)]() & 0xFFFFFFFF
        raise ParseError(f"C expression {text!r} not understood")

    return ev(tree)


class HeaderMap:
    """Every line of the C header, as defines."""

    def __init__(self, path):
        self.path = path
        self.defines = {}
        lines = path.read_text().splitlines()
        guard = None
        for n, line in enumerate(lines, 1):
            if not line.strip() or re.fullmatch(r"/\*.*\*/", line.strip()):
                continue
            m = re.fullmatch(r"#ifndef (\w+)", line)
            if m and guard is None and n <= 2:
                guard = m.group(1)
                continue
            if line == f"#define {guard}" and guard and not self.defines:
                continue
            if line == "#endif" and n == len(lines):
                continue
            m = re.fullmatch(r"#define (VY_\w+)(?:\(([a-z]\w*(?:, [a-z]\w*)*)\))? +(\S.*?)\s*", line)
            if not m:
                raise ParseError(f"header line {n}: {line!r}")
            name, params, body = m.group(1), m.group(2), m.group(3)
            if name in self.defines:
                raise ParseError(f"header line {n}: {name} defined twice")
            params = params.split(", ") if params else []
            self.defines[name] = {"params": params, "body": body, "line": n}
            c_eval(body, {p: 1 for p in params})
        if guard is None or lines[-1] != "#endif":
            raise ParseError("header has no include guard")
        self.used = set()

    def has(self, name):
        return name in self.defines

    def const(self, name):
        d = self.defines.get(name)
        if d is None:
            raise KeyError(name)
        if d["params"]:
            raise ParseError(f"{name} takes parameters")
        self.used.add(name)
        return c_eval(d["body"], {})

    def offset(self, name, count):
        """Base and strides of an offset macro, checked linear."""
        d = self.defines[name]
        self.used.add(name)
        params = d["params"]
        if len(params) != count:
            raise ParseError(f"{name} takes {len(params)} indices, expected {count}")
        zero = {p: 0 for p in params}
        base = c_eval(d["body"], zero)
        strides = [(p, c_eval(d["body"], {**zero, p: 1}) - base) for p in params]
        probe = {p: 3 + 2 * k for k, p in enumerate(params)}
        if c_eval(d["body"], probe) != base + sum(s * probe[p] for p, s in strides):
            raise ParseError(f"{name} is not linear in its indices")
        return base, strides

    def field(self, name):
        """(lsb, width) of a bit, a field setter or getter, or a mask."""
        d = self.defines[name]
        self.used.add(name)
        body = d["body"].replace(" ", "")
        if not d["params"]:
            m = re.fullmatch(r"\(1u<<(\d+)\)", body)
            if m:
                return int(m.group(1)), 1
            return contiguous(c_eval(d["body"], {}))
        if len(d["params"]) != 1:
            raise ParseError(f"{name} is not a field")
        x = d["params"][0]
        m = re.fullmatch(rf"\(\(\({x}\)&(\w+)\)<<(\d+)\)", body)
        if m:
            lsb, width = contiguous(c_eval(m.group(1), {}))
            if lsb:
                raise ParseError(f"{name}: mask not at bit 0")
            return int(m.group(2)), width
        m = re.fullmatch(rf"\(\(\({x}\)>>(\d+)\)&(\w+)\)", body)
        if m:
            lsb, width = contiguous(c_eval(m.group(2), {}))
            if lsb:
                raise ParseError(f"{name}: mask not at bit 0")
            return int(m.group(1)), width
        raise ParseError(f"{name}: field macro {d['body']!r} not understood")

    def reset(self, name):
        d = self.defines[name]
        self.used.add(name)
        if not d["params"]:
            return c_eval(d["body"], {})
        return lambda *i: c_eval(d["body"], dict(zip(d["params"], i)))


# SYSTEMVERILOG PACKAGES

def sv_number(text):
    m = re.fullmatch(r"(\d+)'s?([bdh])([0-9a-fA-F_]+)", text)
    if not m:
        raise ParseError(f"package value {text!r}")
    return int(m.group(3).replace("_", ""), {"b": 2, "d": 10, "h": 16}[m.group(2)])


class PackageMap:
    """Every localparam of vy_pkg and vy_reg_pkg, evaluated by the elaborator."""

    def __init__(self, workdir):
        slang = shutil.which("slang")
        if slang is None:
            raise ParseError("slang is not installed, so the package cannot be evaluated")
        workdir.mkdir(parents=True, exist_ok=True)
        top = workdir / "regmap_top.sv"
        top.write_text("module regmap_top;\n  import vy_reg_pkg::*;\nendmodule\n")
        out = workdir / "packages.json"
        run = subprocess.run([slang, "--quiet", str(BASE_PKG), str(REG_PKG), str(top),
                              "--top", "regmap_top", "--ast-json", str(out)],
                             capture_output=True, text=True, timeout=300)
        if run.returncode != 0:
            raise ParseError(f"elaboration of the packages failed:\n{run.stdout}{run.stderr}")
        tree = json.loads(out.read_text())
        self.params = {}
        self.enums = {}
        for unit in tree["design"]["members"]:
            for member in unit.get("members", []):
                if member.get("kind") == "Package":
                    self.collect(member["name"], member)
        for pkg in ("vy_pkg", "vy_reg_pkg"):
            if pkg not in self.params:
                raise ParseError(f"package {pkg} not elaborated")
        self.comments = {}
        self.read_text(REG_PKG, "vy_reg_pkg")
        self.read_text(BASE_PKG, "vy_pkg")
        self.used = set()

    def collect(self, package, node):
        values = self.params.setdefault(package, {})
        stack = [node]
        while stack:
            n = stack.pop()
            if isinstance(n, dict):
                if n.get("kind") == "Parameter":
                    values[n["name"]] = sv_number(n["value"])
                elif n.get("kind") == "EnumValue":
                    self.enums[n["name"]] = sv_number(n["value"])
                if n.get("kind") not in ("Subroutine",):
                    stack.extend(n.values())
            elif isinstance(n, list):
                stack.extend(n)

    def read_text(self, path, package):
        """Every localparam line, with the comment at its end."""
        text = path.read_text().splitlines()
        for n, line in enumerate(text, 1):
            if "localparam" not in line:
                continue
            m = re.fullmatch(r"\s*localparam\s+(?:logic\s*(?:\[[^]]+\])*|int unsigned|\w+)\s+(\w+)\s*="
                             r"[^;]*;?\s*(?://\s*(.*))?", line)
            if not m:
                raise ParseError(f"{path.name} line {n}: {line.strip()!r}")
            if m.group(1) not in self.params[package]:
                raise ParseError(f"{path.name} line {n}: {m.group(1)} not elaborated")
            self.comments[m.group(1)] = m.group(2) or ""

    def __getitem__(self, name):
        for pkg in ("vy_reg_pkg", "vy_pkg"):
            if name in self.params[pkg]:
                self.used.add(name)
                return self.params[pkg][name]
        raise KeyError(name)

    def has(self, name):
        return any(name in p for p in self.params.values())

    def comment_strides(self, name):
        """'+ 0x20 * lane + 4 * kind' after a base localparam."""
        comment = self.comments.get(name, "")
        m = re.fullmatch(r"\+ (.*?)(?:, .*)?", comment)
        if not m:
            raise ParseError(f"{name} gives no stride in its comment {comment!r}")
        _, strides = linear_offset("0x0 + " + m.group(1), None)
        return strides

    def comment_range(self, name):
        comment = self.comments.get(name, "")
        m = re.fullmatch(r"(\d+:\d+)(?:\s.*)?", comment)
        return bit_range(m.group(1)) if m else None


def apb_read_only():
    """Registers and regions the decode answers with an error on a write."""
    text = APB.read_text()
    m = re.search(r"// DECODE\n(.*?)\n  end\n", text, re.S)
    if not m:
        raise ParseError("decode block of the APB module not found")
    decode = m.group(1)
    regs = set()
    m = re.search(r"read_only_d = ((?:\(addr_q == REG_\w+\)(?: \|\|\s+)?)+);", decode)
    if not m:
        raise ParseError("read-only register list of the decode not found")
    regs.update(re.findall(r"REG_(\w+)", m.group(1)))
    for reg, body in re.findall(r"if \(addr_q == REG_(\w+)\) begin(.*?)end", decode, re.S):
        if "read_only_d = 1'b1" in body:
            regs.add(reg)
    regions = set()
    for block in re.split(r"end else if", decode):
        region = re.search(r"region_d\s*=\s*REGION_(\w+);", block)
        if region and re.search(r"read_only_d\s*=\s*1'b1;\s*(?:end|$)", block):
            regions.add(region.group(1))
    return regs, regions


def ctrl_access(read_only):
    """Access of each control register as the register block implements it."""
    text = CTRL.read_text()
    pulses = set(re.findall(r"pulse_write && \(ctrl_addr == REG_(\w+)\)", text))
    readable = set(re.findall(r"^\s*REG_(\w+): ctrl_rdata_d = ", text, re.M))
    if not pulses or not readable:
        raise ParseError("pulse or read-back registers of the control block not found")
    access = {}
    for name in read_only:
        access[name] = "RO"
    for name in readable | pulses:
        if name in read_only:
            continue
        if name in pulses:
            access[name] = "RW1" if name in readable else "W1P"
        else:
            access[name] = "RW"
    return access


def sv_const(text, package):
    """A width or bound such as 'N_LANES-1' from the package."""
    tree = ast.parse(text.strip(), mode="eval").body

    def ev(node):
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and package.has(node.id):
            return package[node.id]
        if isinstance(node, ast.BinOp) and isinstance(node.op, (ast.Add, ast.Sub)):
            a, b = ev(node.left), ev(node.right)
            return a + b if isinstance(node.op, ast.Add) else a - b
        raise ParseError(f"bound {text!r} not understood")

    return ev(tree)


def ctrl_resets(package):
    """Reset value of each live control register, as read back after reset."""
    text = CTRL.read_text()
    widths = {}
    for kind, high, name in re.findall(r"^\s*(logic(?:\s*\[([^\]:]+):0\])?|bcid_t)\s+(\w+_q);",
                                       text, re.M):
        widths[name] = (package["BCID_W"] if kind == "bcid_t"
                        else sv_const(high, package) + 1 if high else 1)
    flops = {}
    for block in re.findall(r"if \(!rst_ni\) begin\n(.*?)\n\s*end else", text, re.S):
        for name, value in re.findall(r"(\w+_q)\s*<=\s*([^;]+);", block):
            if name not in widths:
                raise ParseError(f"width of {name} not found")
            ones = (1 << widths[name]) - 1
            if value in ("'0", "1'b0"):
                flops[name] = 0
            elif value in ("'1", "1'b1"):
                flops[name] = ones
            elif package.has(value):
                flops[name] = package[value] & ones
            else:
                raise ParseError(f"reset value {value!r} of {name} not understood")
    resets = {}
    for reg, expr in re.findall(r"^\s*REG_(\w+): ctrl_rdata_d = ([^;]+);", text, re.M):
        m = re.fullmatch(r"(?:32'\()?(\w+_q)(?:\[([^\]:]+):([^\]]+)\])?\)?(?: << (\w+))?", expr)
        if not m or m.group(1) not in flops:
            continue
        value = flops[m.group(1)]
        if m.group(2):
            high, low = sv_const(m.group(2), package), sv_const(m.group(3), package)
            value = (value >> low) & ((1 << (high - low + 1)) - 1)
        if m.group(4):
            value <<= package[m.group(4)]
        resets[reg] = value
    return resets


# BINDINGS
# How each register of the interface note is named in the header and the
# package. A register, field or define that no binding reaches fails.

C_FIELD_PREFIX = {"ITEM_TERMS": "TERMS", "ITEM_CLUSTER": "CLUSTER", "EG_COND": "CLUS_COND",
                  "TAU_COND": "CLUS_COND", "ITEM_TOPO": "TOPO", "JET_MHT_COND": "JMHT_COND",
                  "JET_MHT_RANGE": "JMHT_RANGE"}

C_COUNTS = {"row": "VY_N_ROWS", "w": "VY_N_WINDOWS", "c": "VY_N_JET_CONDS",
            "i": "VY_N_ITEMS", "b": "VY_N_BUCKETS", "lane": "VY_N_LANES",
            "kind": "VY_N_ERR_KINDS", "cause": "VY_N_VETO_CAUSES", "item": "VY_N_ITEMS",
            "phi": "VY_N_PHI", "bin": "VY_N_ETA_BINS", "etbin": "VY_N_ET_BINS",
            "t": "VY_N_TRIJET_WINDOWS"}
C_COUNTS_N = {"HT_THRESHOLD": "VY_N_HT_THRESHOLDS", "MHT2_THRESHOLD_LO": "VY_N_MHT2_THRESHOLDS",
              "MHT2_THRESHOLD_HI": "VY_N_MHT2_THRESHOLDS", "RULE": "VY_N_RULES"}

SV_COUNTS = {"row": "N_ROWS", "w": "N_WINDOWS", "c": "N_JET_CONDS", "i": "N_ITEMS",
             "b": "N_BUCKETS", "lane": "N_LANES", "kind": "N_ERR_KINDS",
             "cause": "N_VETO_CAUSES", "item": "N_ITEMS", "phi": "N_PHI", "bin": "N_ETA_BINS",
             "etbin": "N_ET_BINS", "t": "N_TRIJET_WINDOWS"}
SV_COUNTS_N = {"HT_THRESHOLD": "N_HT_THR", "MHT2_THRESHOLD_LO": "N_MHT_THR",
               "MHT2_THRESHOLD_HI": "N_MHT_THR", "RULE": "N_RULES"}

# an index whose count is not the one its letter gives elsewhere
C_COUNTS_REG = {("EG_COND", "c"): "VY_N_CLUS_CONDS", ("TAU_COND", "c"): "VY_N_CLUS_CONDS",
                ("JET_MHT_COND", "c"): "VY_N_JET_MHT_CONDS",
                ("JET_MHT_RANGE", "c"): "VY_N_JET_MHT_CONDS"}
SV_COUNTS_REG = {("EG_COND", "c"): "N_CLUS_CONDS", ("TAU_COND", "c"): "N_CLUS_CONDS",
                 ("JET_MHT_COND", "c"): "N_JET_MHT_CONDS",
                 ("JET_MHT_RANGE", "c"): "N_JET_MHT_CONDS"}


def c_count(reg, index):
    if (reg, index) in C_COUNTS_REG:
        return C_COUNTS_REG[(reg, index)]
    return C_COUNTS_N.get(reg) if index == "n" else C_COUNTS.get(index)


def sv_count(reg, index):
    if (reg, index) in SV_COUNTS_REG:
        return SV_COUNTS_REG[(reg, index)]
    return SV_COUNTS_N.get(reg) if index == "n" else SV_COUNTS.get(index)

# staging records: register -> (base, stride, word in record)
SV_RECORDS = {
    "MHT2_THRESHOLD_LO": ("REG_MHT2_THRESHOLD_BASE", "MHT2_STRIDE", "MHT2_LO"),
    "MHT2_THRESHOLD_HI": ("REG_MHT2_THRESHOLD_BASE", "MHT2_STRIDE", "MHT2_HI"),
    "WIN_M2_LOW": ("REG_WINDOW_BASE", "WINDOW_STRIDE", "WINDOW_M2_LOW"),
    "WIN_M2_HIGH": ("REG_WINDOW_BASE", "WINDOW_STRIDE", "WINDOW_M2_HIGH"),
    "WIN_DETA_LOW": ("REG_WINDOW_BASE", "WINDOW_STRIDE", "WINDOW_DETA_LOW"),
    "WIN_DETA_HIGH": ("REG_WINDOW_BASE", "WINDOW_STRIDE", "WINDOW_DETA_HIGH"),
    "JET_ET": ("REG_JET_COND_BASE", "JET_COND_STRIDE", "JET_COND_ET"),
    "JET_ETA_MIN": ("REG_JET_COND_BASE", "JET_COND_STRIDE", "JET_COND_ETA_MIN"),
    "JET_ETA_MAX": ("REG_JET_COND_BASE", "JET_COND_STRIDE", "JET_COND_ETA_MAX"),
    "ITEM_TERMS": ("REG_ITEM_BASE", "ITEM_STRIDE", "ITEM_TERMS"),
    "ITEM_VETO_MASK": ("REG_ITEM_BASE", "ITEM_STRIDE", "ITEM_VETO_MASK"),
    "ITEM_PRESCALE": ("REG_ITEM_BASE", "ITEM_STRIDE", "ITEM_PRESCALE"),
    "ITEM_CLUSTER": ("REG_ITEM_BASE", "ITEM_STRIDE", "ITEM_CLUSTER"),
    "BUCKET_CREDIT": ("REG_BUCKET_BASE", "BUCKET_STRIDE", "BUCKET_CREDIT"),
    "BUCKET_DEPTH": ("REG_BUCKET_BASE", "BUCKET_STRIDE", "BUCKET_DEPTH"),
    "TRIJET_M2_LOW": ("REG_TRIJET_WINDOW_BASE", "TRIJET_WINDOW_STRIDE", "TRIJET_M2_LOW"),
    "TRIJET_M2_HIGH": ("REG_TRIJET_WINDOW_BASE", "TRIJET_WINDOW_STRIDE", "TRIJET_M2_HIGH"),
    "TRIJET_ET_MIN": ("REG_TRIJET_WINDOW_BASE", "TRIJET_WINDOW_STRIDE", "TRIJET_ET_MIN"),
    "TRIJET_DETA_MAX": ("REG_TRIJET_WINDOW_BASE", "TRIJET_WINDOW_STRIDE", "TRIJET_DETA_MAX"),
    "JET_MHT_COND": ("REG_JET_MHT_BASE", "JET_MHT_STRIDE", "JET_MHT_COND"),
    "JET_MHT_RANGE": ("REG_JET_MHT_BASE", "JET_MHT_STRIDE", "JET_MHT_RANGE"),
}

# width of the value field of a control register, from the package
SV_CONTROL_WIDTH = {
    "ID": lambda p: 32,
    "LANE_ENABLE_LO": lambda p: min(p["N_LANES"], 32),
    "LANE_ENABLE_HI": lambda p: p["N_LANES"] - 32,
    "SLOT": lambda p: p["SLOT_W"],
    "ORBIT": lambda p: p["BCID_W"],
    "CFG_ERROR_LO": lambda p: min(p["N_BUCKETS"], 32),
    "CFG_ERROR_HI": lambda p: p["N_BUCKETS"] - 32,
    "SPY_BCID": lambda p: p["BCID_W"],
    "SPY_EVENT": lambda p: p["EVNUM_W"],
    "SPY_ADDR": lambda p: p["SPY_ADDR_W"],
    "SPY_DATA": lambda p: 32,
}
SV_CONTROL_RESET = {"ID": "ID_VALUE", "ORBIT": "ORBIT_DEFAULT"}

# The package names no field of these, so their fields are not compared to it.
SV_NO_FIELDS = {"RESYNC", "COMMIT", "COUNTER_CLEAR", "HOT_CLEAR"}

# localparams of vy_reg_pkg that hold no register, offset, field or reset
SV_INTERNAL = {
    "SPY_ADDR_W", "STAGE_BASE", "STAGE_WORDS", "STAGE_IDX_W", "MASK_WORDS_PER_ROW",
    "WORD_LSB", "MASK_WORD_W", "MASK_ROW_LSB", "MASK_ENTRY_W", "LUT_ENTRY_W", "HOT_ROW_LSB",
    "HOT_ENTRY_W", "CTRL_IDX_W", "CTRL_WORDS", "COUNTER_IDX_W", "COUNTER_END", "STAGE_END",
    "MASK_WINDOW_END", "LUT_WINDOW_END", "HOT_WINDOW_END", "CNT_PARITY", "CNT_SATURATED",
    "CNT_MASKS_SET", "CNT_MASKS_RELEASED", "CNT_DECIDED", "CNT_ACCEPTED", "CNT_DROPPED",
    "CNT_VETO", "CNT_ITEM_FIRED", "CNT_ITEM_ACCEPTED", "STAGE_RESET", "STAGE_IMPL",
    "ISO_ENTRY_W", "ISO_WINDOW_END",
}

C_WINDOWS = {"mask": {"": "VY_MASK_WORD"}, "LUT": {"0": "VY_LUT_MULT", "1": "VY_LUT_OFFSET"},
             "e/γ iso": {"": "VY_EG_ISO"}, "tau iso": {"": "VY_TAU_ISO"},
             "hot tower": {"": "VY_HOT_TOWER"}}
C_WINDOW_FIELDS = {("LUT", "0", "multiplier"): "VY_LUT_MULT_MASK",
                   ("LUT", "1", "offset"): "VY_LUT_OFFSET_MASK",
                   ("e/γ iso", "", "threshold"): "VY_ISO_THRESHOLD_MASK",
                   ("tau iso", "", "threshold"): "VY_ISO_THRESHOLD_MASK",
                   ("hot tower", "", "count"): "VY_HOT_COUNT_MASK",
                   ("hot tower", "", "auto-mask"): "VY_HOT_AUTO_MASK",
                   ("mask", "", ""): None, ("mask", "last", ""): "VY_MASK_LAST_WORD_MASK"}
C_WINDOW_COUNTS = {("mask", "row"): "VY_N_ROWS", ("mask", "w"): "VY_N_MASK_WORDS",
                   ("LUT", "bin"): "VY_N_ETA_BINS", ("LUT", "etbin"): "VY_N_ET_BINS",
                   ("e/γ iso", "bin"): "VY_N_ETA_BINS", ("e/γ iso", "isobin"): "VY_N_ISO_ET_BINS",
                   ("tau iso", "bin"): "VY_N_ETA_BINS", ("tau iso", "isobin"): "VY_N_ISO_ET_BINS",
                   ("hot tower", "row"): "VY_N_ROWS", ("hot tower", "phi"): "VY_N_PHI"}
SV_WINDOW_REGIONS = {"mask": "MASK", "LUT": "LUT", "e/γ iso": "ISO", "tau iso": "ISO", "hot tower": "HOT"}
SV_WINDOWS = {"mask": "MASK_WINDOW_BASE", "LUT": "LUT_WINDOW_BASE", "e/γ iso": "EG_ISO_WINDOW_BASE",
              "tau iso": "TAU_ISO_WINDOW_BASE", "hot tower": "HOT_WINDOW_BASE"}
SV_WINDOW_COUNTS = {("mask", "row"): "N_ROWS", ("mask", "w"): "MASK_WORDS_PER_ROW",
                    ("LUT", "bin"): "N_ETA_BINS", ("LUT", "etbin"): "N_ET_BINS",
                    ("LUT", "k"): None, ("e/γ iso", "bin"): "N_ETA_BINS",
                    ("e/γ iso", "isobin"): "N_ISO_ET_BINS", ("tau iso", "bin"): "N_ETA_BINS",
                    ("tau iso", "isobin"): "N_ISO_ET_BINS", ("hot tower", "row"): "N_ROWS",
                    ("hot tower", "phi"): "N_PHI"}
SV_WINDOW_FIELDS = {("LUT", "0", "multiplier"): lambda p: (0, p["CALIB_MULT_W"]),
                    ("LUT", "1", "offset"): lambda p: (0, p["CALIB_OFFSET_W"]),
                    ("e/γ iso", "", "threshold"): lambda p: (0, p["ISO_THR_W"]),
                    ("tau iso", "", "threshold"): lambda p: (0, p["ISO_THR_W"]),
                    ("hot tower", "", "count"): lambda p: (0, p["HOT_LEVEL_W"]),
                    ("hot tower", "", "auto-mask"): None,
                    ("mask", "", ""): lambda p: (0, 32),
                    ("mask", "last", ""): lambda p: (0, p["N_PHI"] - 32 * (p["MASK_WORDS_PER_ROW"] - 1))}


def fmt(value):
    return "none" if value is None else f"0x{value:X}" if isinstance(value, int) else str(value)


def sample_indices(reg):
    """Every element of a register array, or the one element of a register."""
    counts = [reg.counts[name] for name, _ in reg.strides]
    out = [()]
    for count in counts:
        out = [prefix + (k,) for prefix in out for k in range(count)]
    return out


def name_words(text):
    return set(text.lower().replace("-", " ").replace("_", " ").split())


# FIXTURES

@pytest.fixture(scope="module")
def doc():
    return DocMap(DOC)


@pytest.fixture(scope="module")
def header():
    return HeaderMap(HEADER)


@pytest.fixture(scope="module")
def package(tmp_path_factory):
    return PackageMap(tmp_path_factory.mktemp("regmap"))


# CHECKS

def test_sources_parse(tmp_path):
    """Every table row, define and localparam of the three sources is understood."""
    errors = []
    for reader in (lambda: DocMap(DOC), lambda: HeaderMap(HEADER), lambda: PackageMap(tmp_path)):
        try:
            reader()
        except ParseError as error:
            errors.append(str(error))
    assert not errors, "\n".join(errors)


def compile_c(source):
    gcc = shutil.which("gcc")
    assert gcc, "gcc is not installed"
    return subprocess.run([gcc, *GCC_FLAGS, str(source)], capture_output=True, text=True)


def test_header_compiles(tmp_path):
    """The header alone, and included twice."""
    alone = compile_c(HEADER)
    assert alone.returncode == 0, alone.stderr
    source = tmp_path / "regs_twice.c"
    source.write_text(f'#include "{HEADER}"\n#include "{HEADER}"\n')
    twice = compile_c(source)
    assert twice.returncode == 0, twice.stderr


def test_header_values_agree_with_compiler(tmp_path, header):
    """The compiler evaluates every define to the value this check reads."""
    checks = []
    for n, (name, d) in enumerate(sorted(header.defines.items())):
        args = {p: 2 + k for k, p in enumerate(d["params"])}
        value = c_eval(d["body"], args)
        call = name + (f"({', '.join(str(args[p]) + 'u' for p in d['params'])})" if d["params"] else "")
        checks.append(f"typedef char check_{n}[({call}) == {value}u ? 1 : -1];")
    source = tmp_path / "regs_values.c"
    source.write_text(f'#include "{HEADER}"\n' + "\n".join(checks) + "\n")
    run = compile_c(source)
    assert run.returncode == 0, run.stderr


def check_fields(errors, where, ref_fields, other_fields, other_name):
    ref = {(f.name, f.lsb, f.width) for f in ref_fields}
    other = {(f.name, f.lsb, f.width) for f in other_fields}
    by_name = {f.name: f for f in other_fields if f.name}
    for f in ref_fields:
        if (f.name, f.lsb, f.width) in other:
            continue
        if f.name and f.name in by_name:
            o = by_name[f.name]
            errors.append(f"{where}.{f.name}: bits {f.lsb + f.width - 1}:{f.lsb} in the interface "
                          f"note, {o.lsb + o.width - 1}:{o.lsb} in {other_name}")
        else:
            label = f.name or f"{f.lsb + f.width - 1}:{f.lsb}"
            errors.append(f"{where}.{label}: missing in {other_name}")
    for o in other - ref:
        if not (o[0] and any(f.name == o[0] for f in ref_fields)):
            label = o[0] or f"{o[1] + o[2] - 1}:{o[1]}"
            errors.append(f"{where}.{label}: in {other_name} only")


def header_fields(header, reg, registers):
    """Field defines of a register. A register with none is 32 bits wide."""
    prefix = "VY_" + C_FIELD_PREFIX.get(reg.name, reg.name) + "_"
    others = {"VY_" + name for name in registers} | {prefix + "RESET", "VY_ID_VALUE"}
    candidates = [n for n in header.defines if n.startswith(prefix) and n not in others
                  and not (reg.name == "VETO" and not n.endswith("_MASK"))]
    doc_names = {f.name for f in reg.fields if f.name}
    fields = []
    for name in candidates:
        suffix = name[len(prefix):]
        lsb, width = header.field(name)
        # A field the note leaves unnamed may carry a name in the header.
        fields.append(Field(suffix if suffix in doc_names else "", lsb, width))
    if not fields:
        fields.append(Field("", 0, 32))
    return fields


def test_header_matches_note(doc, header):
    errors = []
    for reg in doc.regs.values():
        name = "VY_" + reg.name
        if not header.has(name):
            errors.append(f"{reg.name}: offset missing in the header")
            continue
        base, strides = header.offset(name, len(reg.strides))
        if base != reg.base or [s for _, s in strides] != [s for _, s in reg.strides]:
            errors.append(f"{reg.name}: offset {fmt(reg.base)} {reg.strides} in the interface note, "
                          f"{fmt(base)} {strides} in the header")
        if reg.reset is not None:
            reset_name = "VY_ID_VALUE" if reg.name == "ID" else name + "_RESET"
            values = header.reset(reset_name) if header.has(reset_name) else 0
            for index in sample_indices(reg):
                want = reg.reset(*index) if callable(reg.reset) else reg.reset
                got = values(*index) if callable(values) else values
                if want != got:
                    errors.append(f"{reg.name}{list(index) if index else ''}: reset {fmt(want)} in "
                                  f"the interface note, {fmt(got)} in the header")
                    break
        check_fields(errors, reg.name, reg.fields, header_fields(header, reg, doc.regs),
                     "the header")
        for index, count in reg.counts.items():
            c_name = c_count(reg.name, index)
            if not c_name or not header.has(c_name):
                errors.append(f"{reg.name}[{index}]: count missing in the header ({c_name})")
            elif count is not None and header.const(c_name) != count:
                errors.append(f"{reg.name}[{index}]: {count} values in the interface note, "
                              f"{header.const(c_name)} in the header")

    for (reg, index), values in doc.enums.items():
        prefix = {"kind": "VY_ERR_", "cause": "VY_VETO_"}[index]
        defined = {n: header.const(n) for n, d in header.defines.items()
                   if n.startswith(prefix) and not d["params"]}
        for value, text in enumerate(values):
            match = [n for n, v in defined.items() if v == value]
            if len(match) != 1 or not name_words(match[0][len(prefix):]) <= name_words(text):
                errors.append(f"{reg}[{index}] {value} ({text}): header has {match}")
        for n, v in defined.items():
            if v >= len(values):
                errors.append(f"{reg}[{index}]: {n} = {v} is not in the interface note")
    if header.const("VY_GLOBAL_BUCKET") != doc.global_bucket:
        errors.append(f"global bucket {doc.global_bucket} in the interface note, "
                      f"{header.const('VY_GLOBAL_BUCKET')} in the header")

    for window, info in doc.windows.items():
        for key, c_name in C_WINDOWS[window].items():
            if not header.has(c_name):
                errors.append(f"window {window}: {c_name} missing in the header")
                continue
            strides = [s for s in info["strides"] if s[0] != "k"]
            base, c_strides = header.offset(c_name, len(strides))
            want = info["base"] + 4 * int(key or 0)
            if base != want or [s for _, s in c_strides] != [s for _, s in strides]:
                errors.append(f"window {window}: entry {fmt(want)} {strides} in the interface "
                              f"note, {fmt(base)} {c_strides} in the header")
        for key, fields in info["entries"].items():
            for f in fields:
                c_name = C_WINDOW_FIELDS[(window, key, f.name)]
                if c_name is None:
                    continue
                if not header.has(c_name):
                    errors.append(f"window {window} {f.name or key}: {c_name} missing in the header")
                elif header.field(c_name) != (f.lsb, f.width):
                    errors.append(f"window {window} {f.name or key}: bits {f.lsb}+{f.width} in the "
                                  f"interface note, {header.field(c_name)} in the header")
        for index, count in info["counts"].items():
            c_name = C_WINDOW_COUNTS.get((window, index))
            if c_name and (not header.has(c_name) or header.const(c_name) != count):
                errors.append(f"window {window}[{index}]: {count} values in the interface note, "
                              f"{header.const(c_name) if header.has(c_name) else 'none'} in the header")

    header.const("VY_ID_VALUE")
    unused = sorted(set(header.defines) - header.used)
    for name in unused:
        errors.append(f"{name} (header line {header.defines[name]['line']}) matches nothing in "
                      "the interface note")
    assert not errors, "\n".join(errors)


def sv_offset(package, reg):
    """Base and strides of a register in the package."""
    if reg.name in SV_RECORDS:
        base, stride, word = SV_RECORDS[reg.name]
        if [s for _, s in package.comment_strides(base)] != [package[stride]]:
            raise ParseError(f"{stride} and the comment of {base} differ")
        return package[base] + package[word], [(reg.strides[0][0], package[stride])]
    if package.has("REG_" + reg.name) and not reg.strides:
        return package["REG_" + reg.name], []
    base = "REG_" + reg.name + "_BASE"
    if not package.has(base):
        return None, None
    strides = package.comment_strides(base)
    if len(strides) == len(reg.strides):
        strides = [(name, stride) for (name, _), (_, stride) in zip(reg.strides, strides)]
    return package[base], strides


def sv_fields(package, reg):
    fields = []
    prefix = C_FIELD_PREFIX.get(reg.name, reg.name) + "_"
    for f in reg.fields:
        if f.name and package.has(prefix + f.name):
            lsb = package[prefix + f.name]
            width = package.comment_range(prefix + f.name)
            fields.append(Field(f.name, lsb, width[1] if width else 1))
            if width and width[0] != lsb:
                raise ParseError(f"{prefix + f.name} is {lsb} but its comment gives {width}")
        elif not f.name and reg.name == "SPY_STATUS" and package.has("SPY_STATUS_BCID"):
            fields.append(Field("", package["SPY_STATUS_BCID"], package["BCID_W"]))
    if reg.name in SV_CONTROL_WIDTH:
        fields.append(Field("", 0, SV_CONTROL_WIDTH[reg.name](package)))
    if reg.name == "LANE_ERR":
        fields.append(Field("", 0, package["LANE_ERR_W"]))
    return fields


def test_package_matches_note(doc, package):
    errors = []
    read_only, read_only_regions = apb_read_only()
    control_access = ctrl_access(read_only)
    control_resets = ctrl_resets(package)
    stage_base = package["STAGE_BASE"]
    reset_words = package["STAGE_RESET"]
    impl_words = package["STAGE_IMPL"]
    words = package["STAGE_WORDS"]
    staged = set()

    def stage_word(table, offset):
        index = (offset - stage_base) // 4
        return (table >> (32 * index)) & 0xFFFFFFFF

    for reg in doc.regs.values():
        base, strides = sv_offset(package, reg)
        if base is None:
            errors.append(f"{reg.name}: offset missing in the package")
            continue
        if base != reg.base or [s for _, s in strides] != [s for _, s in reg.strides]:
            errors.append(f"{reg.name}: offset {fmt(reg.base)} {reg.strides} in the interface note, "
                          f"{fmt(base)} {strides} in the package")
        for index, count in reg.counts.items():
            sv_name = sv_count(reg.name, index)
            if count is not None and package[sv_name] != count:
                errors.append(f"{reg.name}[{index}]: {count} values in the interface note, "
                              f"{package[sv_name]} in the package ({sv_name})")

        if package.has("REG_" + reg.name) and package["REG_" + reg.name] < 0x0400:
            sv_access = control_access.get(reg.name, "none")
        elif reg.base < 0x1000:
            sv_access = "RO" if "COUNTER" in read_only_regions else "RW"
        else:
            sv_access = "RO" if "STAGE" in read_only_regions else "RW"
        if reg.access != sv_access:
            errors.append(f"{reg.name}: access {reg.access} in the interface note, {sv_access} "
                          "in the register block")

        if stage_base <= reg.base < stage_base + 4 * words:
            # widths and resets of every element from the staging tables
            sv_counts = {i: package[sv_count(reg.name, i)]
                         for i in reg.counts}
            elements = sample_indices(Reg(reg.name, base, strides, counts=sv_counts))
            for index in elements:
                offset = base + sum(s * k for (_, s), k in zip(strides, index))
                staged.add(offset)
                impl = stage_word(impl_words, offset)
                reset = stage_word(reset_words, offset)
                label = f"{reg.name}{list(index) if index else ''}"
                want = set()
                for f in reg.fields:
                    want.add(bits_of(f.lsb, f.width))
                doc_bits = 0
                for b in want:
                    doc_bits |= b
                if impl != doc_bits:
                    errors.append(f"{label}: implemented bits 0x{doc_bits:X} in the interface "
                                  f"note, 0x{impl:X} in the package")
                    break
                doc_reset = reg.reset(*index) if callable(reg.reset) else reg.reset
                if reset != doc_reset:
                    errors.append(f"{label}: reset {fmt(doc_reset)} in the interface note, "
                                  f"{fmt(reset)} in the package")
                    break
            named = [f for f in reg.fields if f.name]
            if named:
                check_fields(errors, reg.name, named, [f for f in sv_fields(package, reg) if f.name],
                             "the package")
        elif reg.name in SV_NO_FIELDS or (reg.base >= 0x0400 and reg.name != "LANE_ERR"):
            # bit 0 of a command register, and the 32-bit counters
            if sv_fields(package, reg):
                errors.append(f"{reg.name}: the package now gives its fields, bind them")
        else:
            check_fields(errors, reg.name, reg.fields, sv_fields(package, reg), "the package")
            if reg.name in SV_CONTROL_RESET:
                value = package[SV_CONTROL_RESET[reg.name]]
                if value != reg.reset:
                    errors.append(f"{reg.name}: reset {fmt(reg.reset)} in the interface note, "
                                  f"{fmt(value)} in the package")
            if reg.access == "RW" and reg.base < 0x0400:
                value = control_resets.get(reg.name)
                if value != reg.reset:
                    errors.append(f"{reg.name}: reset {fmt(reg.reset)} in the interface note, "
                                  f"{fmt(value)} in the register block")

    for index in range(words):
        offset = stage_base + 4 * index
        if offset not in staged and stage_word(impl_words, offset):
            errors.append(f"staging word {fmt(offset)} is implemented in the package but not in "
                          "the interface note")

    for (reg, index), values in doc.enums.items():
        prefix = {"kind": "VERDICT_", "cause": "VETO_"}[index]
        count = package[{"kind": "N_ERR_KINDS", "cause": "N_VETO_CAUSES"}[index]]
        if count != len(values):
            errors.append(f"{reg}[{index}]: {len(values)} in the interface note, {count} in the "
                          "package")
        if index == "kind":
            names = [n.strip() for n in package.comments["N_ERR_KINDS"].split(",")]
            if names != values:
                errors.append(f"{reg}[kind]: {values} in the interface note, {names} in the package")
            # The counters take kind k from verdict code k + VERDICT_LENGTH.
            for k, n in enumerate(names):
                code = package.enums.get("VERDICT_" + n.upper())
                if code is None or code - package.enums.get("VERDICT_LENGTH", -99) != k:
                    errors.append(f"{reg}[kind] {k} {n}: verdict code {code} in the package")
        else:
            for value, text in enumerate(values):
                match = [n for n in package.params["vy_pkg"] if n.startswith(prefix)
                         and package[n] == value]
                if len(match) != 1 or not name_words(match[0][len(prefix):]) <= name_words(text):
                    errors.append(f"{reg}[{index}] {value} ({text}): package has {match}")
    if package["N_BUCKETS"] - 1 != doc.global_bucket:
        errors.append(f"global bucket {doc.global_bucket} in the interface note, "
                      f"{package['N_BUCKETS'] - 1} in the package")

    for window, info in doc.windows.items():
        base_name = SV_WINDOWS[window]
        base, strides = package[base_name], package.comment_strides(base_name)
        if base != info["base"] or strides != info["strides"]:
            errors.append(f"window {window}: entry {fmt(info['base'])} {info['strides']} in the "
                          f"interface note, {fmt(base)} {strides} in the package")
        for index, count in info["counts"].items():
            sv_name = SV_WINDOW_COUNTS[(window, index)]
            if sv_name and package[sv_name] != count:
                errors.append(f"window {window}[{index}]: {count} in the interface note, "
                              f"{package[sv_name]} in the package")
        for key, fields in info["entries"].items():
            for f in fields:
                width = SV_WINDOW_FIELDS[(window, key, f.name)]
                if width and width(package) != (f.lsb, f.width):
                    errors.append(f"window {window} {f.name or key}: bits {f.lsb}+{f.width} in "
                                  f"the interface note, {width(package)} in the package")
        if (info["access"] == "RO") != (SV_WINDOW_REGIONS[window] in read_only_regions):
            errors.append(f"window {window}: access {info['access']} in the interface note, "
                          "other in the decode of the register block")

    unused = sorted(n for n in package.params["vy_reg_pkg"]
                    if n not in package.used and n not in SV_INTERNAL)
    for name in unused:
        errors.append(f"{name} of the package matches nothing in the interface note")
    assert not errors, "\n".join(errors)


def test_sizes_header_vs_package(doc, header, package):
    """Array sizes, also those the interface note leaves to the specification."""
    errors = []
    pairs = set()
    for reg in doc.regs.values():
        for index in reg.counts:
            c_name = c_count(reg.name, index)
            sv_name = sv_count(reg.name, index)
            pairs.add((f"{reg.name}[{index}]", c_name, sv_name))
    for (window, index), c_name in C_WINDOW_COUNTS.items():
        pairs.add((f"window {window}[{index}]", c_name, SV_WINDOW_COUNTS[(window, index)]))
    for label, c_name, sv_name in sorted(pairs):
        if not header.has(c_name):
            errors.append(f"{label}: {c_name} missing in the header")
        elif header.const(c_name) != package[sv_name]:
            errors.append(f"{label}: {header.const(c_name)} in the header ({c_name}), "
                          f"{package[sv_name]} in the package ({sv_name})")
    assert not errors, "\n".join(errors)


def test_address_map_covers_registers(doc):
    """Each range of the address map runs from the first to the last mapped byte."""
    spans = []
    for reg in doc.regs.values():
        last = reg.base + sum(s * (reg.counts[i] - 1) for i, s in reg.strides
                              if reg.counts.get(i)) + 3
        if any(reg.counts.get(i) is None for i, _ in reg.strides):
            continue
        spans.append((reg.base, last))
    for info in doc.windows.values():
        last = info["base"] + sum(s * (info["counts"][i] - 1) for i, s in info["strides"]) + 3
        spans.append((info["base"], last))
    errors = []
    for lo, hi, line in doc.ranges:
        inside = [s for s in spans if lo <= s[0] <= hi]
        if not inside:
            errors.append(f"line {line}: no register in {fmt(lo)} to {fmt(hi)}")
            continue
        first, last = min(s[0] for s in inside), max(s[1] for s in inside)
        if first != lo or not (last == hi or (last < hi and (hi + 1) % 16 == 0)):
            errors.append(f"line {line}: range {fmt(lo)} to {fmt(hi)}, registers {fmt(first)} "
                          f"to {fmt(last)}")
    for lo, hi in spans:
        if not any(a <= lo and hi <= b for a, b, _ in doc.ranges):
            errors.append(f"register at {fmt(lo)} outside the address map")
    assert not errors, "\n".join(errors)


def test_id_version(doc, header, package):
    """ID reads 'VY' and version 1.2 in all three sources."""
    values = {"interface note": doc.regs["ID"].reset, "header": header.const("VY_ID_VALUE"),
              "package": package["ID_VALUE"]}
    comment = re.fullmatch(r'"(\w\w)", version (\d+)\.(\d+)', package.comments["ID_VALUE"])
    assert comment, f"ID_VALUE comment {package.comments['ID_VALUE']!r}"
    assert comment.group(1).encode().hex() == f"{ID_BLOCK:04x}"
    assert (int(comment.group(2)), int(comment.group(3))) == ID_VERSION
    for source, value in values.items():
        assert value is not None, f"no ID value in the {source}"
        assert value >> 16 == ID_BLOCK, f"{source}: ID 0x{value:08X}"
        assert ((value >> 8) & 0xFF, value & 0xFF) == ID_VERSION, f"{source}: ID 0x{value:08X}"


# MODEL REGISTER MAP
# The register block's unit test takes its expected values from vymodel.regs,
# so that map is held against the interface note here.

MODEL_WINDOW_REGIONS = {"mask": "mask", "LUT": "lut", "e/γ iso": "iso", "tau iso": "iso",
                        "hot tower": "hot"}


def model_regs():
    import sys
    sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
    from vymodel import regs
    from vymodel.settings import Settings
    return regs, Settings


def element_offsets(base, strides, counts):
    out = [base]
    for name, stride in strides:
        out = [a + stride * k for a in out for k in range(counts[name])]
    return out


def window_entries(info):
    """Every entry address of a window, with its indices."""
    names = [n for n, _ in info["strides"]]
    indices = [()]
    for name in names:
        indices = [i + (k,) for i in indices for k in range(info["counts"][name])]
    return [(info["base"] + sum(s * k for (_, s), k in zip(info["strides"], index)), dict(zip(names, index)))
            for index in indices]


def test_model_matches_note(doc):
    """Addresses, implemented bits, resets and regions of vymodel.regs against the interface note."""
    regs, Settings = model_regs()
    errors = []
    masks = regs.staging_masks()
    resets = regs.staging_words(Settings())
    doc_staging = set()
    doc_counters = set()
    for reg in doc.regs.values():
        offsets = element_offsets(reg.base, reg.strides, reg.counts)
        if reg.base >= 0x1000:
            bits = 0
            for f in reg.fields:
                bits |= bits_of(f.lsb, f.width)
            for index, addr in zip(sample_indices(reg), offsets):
                doc_staging.add(addr)
                want = reg.reset(*index) if callable(reg.reset) else reg.reset
                label = f"{reg.name}{list(index) if index else ''} ({fmt(addr)})"
                if addr not in masks:
                    errors.append(f"{label}: not a staging register of the model")
                    continue
                if masks[addr] != bits:
                    errors.append(f"{label}: implemented bits {fmt(bits)} in the interface note, "
                                  f"{fmt(masks[addr])} in the model")
                if resets[addr] != want:
                    errors.append(f"{label}: reset {fmt(want)} in the interface note, "
                                  f"{fmt(resets[addr])} in the model")
        elif reg.base >= 0x0400:
            doc_counters.update(offsets)
        else:
            model = regs.CONTROL_REGS.get(reg.base)
            if model is None:
                errors.append(f"{reg.name}: {fmt(reg.base)} is not a control register of the model")
                continue
            if (model[0], model[1]) != (reg.access, reg.reset):
                errors.append(f"{reg.name}: {reg.access} reset {fmt(reg.reset)} in the interface note, "
                              f"{model[0]} reset {fmt(model[1])} in the model")
    for addr in sorted(set(masks) - doc_staging):
        errors.append(f"staging register {fmt(addr)} of the model is not in the interface note")
    if set(regs.counter_addresses()) != doc_counters:
        errors.append(f"counters: model has {sorted(set(regs.counter_addresses()) ^ doc_counters)} "
                      "where the interface note differs")
    control = {r.base for r in doc.regs.values() if r.base < 0x0400}
    for addr in sorted(set(regs.CONTROL_REGS) - control):
        errors.append(f"control register {fmt(addr)} of the model is not in the interface note")

    # windows: entry addresses, table addresses and regions
    address_of = {"mask": lambda i: regs.mask_addr(i["row"], i["w"]),
                  "LUT": lambda i: regs.lut_addr(i["bin"], i["etbin"], i["k"]),
                  "e/γ iso": lambda i: regs.iso_addr(regs.ISO_EG, i["bin"], i["isobin"]),
                  "tau iso": lambda i: regs.iso_addr(regs.ISO_TAU, i["bin"], i["isobin"]),
                  "hot tower": lambda i: regs.hot_addr(i["row"], i["phi"])}
    if set(doc.windows) != set(address_of):
        errors.append(f"windows {sorted(doc.windows)} in the interface note, {sorted(address_of)} bound")
    doc_windows = set()
    for window, info in doc.windows.items():
        if window not in address_of:
            continue
        for addr, index in window_entries(info):
            doc_windows.add(addr)
            got = address_of[window](index)
            if got != addr:
                errors.append(f"window {window} {index}: {fmt(addr)} in the interface note, {fmt(got)} "
                              "in the model")
            if regs.region(addr) != MODEL_WINDOW_REGIONS[window]:
                errors.append(f"window {window} {fmt(addr)}: model region {regs.region(addr)}")
            if window.endswith(" iso"):
                kind = regs.ISO_EG if window == "e/γ iso" else regs.ISO_TAU
                table = regs.iso_table_addr(kind, index["bin"], index["isobin"])
                # table port word address: bit 8 kind, 7:4 eta bin, 3:0 isolation ET bin
                if table != kind * 256 + index["bin"] * 16 + index["isobin"] or table >= 512:
                    errors.append(f"window {window} {index}: table address {fmt(table)}")
                if regs.iso_entry(addr) != (kind, index["bin"], index["isobin"]):
                    errors.append(f"window {window} {fmt(addr)}: model entry {regs.iso_entry(addr)}")

    # whole address space: mapped exactly where the note maps
    mapped = doc_staging | doc_counters | control | doc_windows
    wrong = [addr for addr in range(0, 1 << 16, 4) if (regs.region(addr) is not None) != (addr in mapped)]
    for addr in wrong[:20]:
        errors.append(f"{fmt(addr)}: model region {regs.region(addr)}, "
                      f"{'mapped' if addr in mapped else 'unmapped'} in the interface note")
    if len(wrong) > 20:
        errors.append(f"... {len(wrong) - 20} more addresses")
    unaligned = [a for a in (0x0001, 0x1002, 0x140F, 0x5001, 0x5403) if regs.region(a) is not None]
    if unaligned:
        errors.append(f"unaligned addresses mapped in the model: {[fmt(a) for a in unaligned]}")
    if regs.ID_VALUE >> 16 != ID_BLOCK or ((regs.ID_VALUE >> 8) & 0xFF, regs.ID_VALUE & 0xFF) != ID_VERSION:
        errors.append(f"model ID {fmt(regs.ID_VALUE)}")
    assert not errors, "\n".join(errors)


def test_model_staging_round_trip():
    """Staging words of random settings unpack to the same settings, including the candidate fields."""
    import random
    regs, Settings = model_regs()
    from vymodel.settings import SETTINGS_W
    masks = regs.staging_masks()
    r = random.Random(11)
    for _ in range(20):
        s = Settings.unpack(r.getrandbits(SETTINGS_W))
        words = regs.staging_words(s)
        assert set(words) == set(masks)
        assert all(value & ~masks[addr] == 0 for addr, value in words.items())
        assert regs.settings_from_staging(words) == s
    s = Settings()
    s.item[5].use_eg, s.item[5].eg_sel, s.item[5].eg_min = 1, 7, 13
    s.item[5].use_tau, s.item[5].tau_sel, s.item[5].tau_min = 1, 2, 12
    s.eg_cond[3].et, s.eg_cond[3].iso, s.eg_cond[3].eta_min, s.eg_cond[3].eta_max = 16383, 1, 4, 54
    s.tau_cond[7].et, s.tau_cond[7].eta_min = 9207, 55
    s.eg_seed_threshold, s.tau_seed_threshold, s.eg_had_frac_max, s.eg_fg_veto = 1023, 1, 0, 1
    words = regs.staging_words(s)
    assert words[0x140C + 0x10 * 5] == 0x1 | 0x2 | (7 << 4) | (13 << 8) | (2 << 12) | (12 << 16)
    assert words[0x1720 + 4 * 3] == 16383 | (1 << 15) | (4 << 16) | (54 << 24)
    assert words[0x1740 + 4 * 7] == 9207 | (55 << 16) | (63 << 24)
    assert (words[0x1238], words[0x123C], words[0x1280], words[0x1284]) == (1023, 1, 0, 1)
    s.seed_row_min, s.seed_row_max = 4, 59
    s.window[2].deta_low, s.window[2].deta_high = 55, 95
    words = regs.staging_words(s)
    assert (words[0x1288], words[0x128C]) == (4, 59)
    assert (words[0x1328], words[0x132C]) == (55, 95)
    assert regs.settings_from_staging(words) == s
