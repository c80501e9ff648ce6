import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[4]


def _number(text):
    text = text.strip().replace("_", "")
    m = re.fullmatch(r"(\d*)'([sS]?)([bdhoBDHO])([0-9a-fA-FxXzZ?]+)", text)
    if m:
        base = {"b": 2, "d": 10, "h": 16, "o": 8}[m.group(3).lower()]
        return int(m.group(4), base)
    return None


class Logic:
    def __init__(self, width, signed=False):
        self.width = width
        self.signed = signed

    def pack(self, value):
        value = int(value or 0)
        if not self.signed:
            assert 0 <= value < (1 << self.width), f"{value} does not fit {self.width} bits"
        return value & ((1 << self.width) - 1)

    def unpack(self, bits):
        bits &= (1 << self.width) - 1
        if self.signed and bits >> (self.width - 1):
            bits -= 1 << self.width
        return bits


class Array:
    def __init__(self, count, elem):
        self.count = count
        self.elem = elem
        self.width = count * elem.width

    def pack(self, value):
        if isinstance(value, int):
            assert 0 <= value < (1 << self.width)
            return value
        value = value if value is not None else [None] * self.count
        assert len(value) == self.count, f"{len(value)} elements for an array of {self.count}"
        out = 0
        for i, item in enumerate(value):
            out |= self.elem.pack(item) << (i * self.elem.width)
        return out

    def unpack(self, bits):
        mask = (1 << self.elem.width) - 1
        return [self.elem.unpack((bits >> (i * self.elem.width)) & mask) for i in range(self.count)]


class Struct:
    def __init__(self, fields):
        self.fields = fields  # list of (name, type), first field is the MSB end
        self.width = sum(t.width for _, t in fields)

    def pack(self, value):
        if isinstance(value, int):
            assert 0 <= value < (1 << self.width)
            return value
        value = value or {}
        unknown = set(value) - {n for n, _ in self.fields}
        assert not unknown, f"unknown fields {unknown}"
        out = 0
        for name, typ in self.fields:
            out = (out << typ.width) | typ.pack(value.get(name))
        return out

    def unpack(self, bits):
        out = {}
        shift = self.width
        for name, typ in self.fields:
            shift -= typ.width
            out[name] = typ.unpack((bits >> shift) & ((1 << typ.width) - 1))
        return out

    def offset(self, name):
        shift = self.width
        for field, typ in self.fields:
            shift -= typ.width
            if field == name:
                return shift, typ.width
        raise KeyError(name)


class Package:
    def __init__(self, paths=None):
        self.params = {}
        self.types = {}
        paths = paths or [ROOT / "rtl" / "pkg" / "vy_pkg.sv"]
        for path in paths:
            self._parse(Path(path).read_text())

    def _eval(self, expr):
        expr = expr.strip()
        num = _number(expr)
        if num is not None:
            return num
        expr = re.sub(r"\$clog2\(([^)]*)\)", r"((\1)-1).bit_length()", expr)
        expr = re.sub(r"\b\w+'\((.*)\)", r"(\1)", expr)
        expr = re.sub(r"(\d*)'[sS]?[dDhHbB][0-9a-fA-F_]+", lambda m: str(_number(m.group(0))), expr)
        expr = expr.replace("/", "//")
        return int(eval(expr, {}, dict(self.params)))

    def _dims(self, text):
        dims = []
        for hi, lo in re.findall(r"\[([^:\]]+):([^\]]+)\]", text):
            dims.append(self._eval(hi) - self._eval(lo) + 1)
        return dims

    def _type(self, base, dims_text, signed=False):
        dims = self._dims(dims_text)
        if base == "logic" or base == "bit":
            typ = Logic(dims[-1] if dims else 1, signed)
            dims = dims[:-1]
        else:
            typ = self.types[base]
        for count in reversed(dims):
            typ = Array(count, typ)
        return typ

    def _statements(self, text):
        depth = 0
        current = []
        for ch in text:
            if ch == "{":
                depth += 1
            elif ch == "}":
                depth -= 1
            if ch == ";" and depth == 0:
                yield " ".join("".join(current).split())
                current = []
            else:
                current.append(ch)

    def _parse(self, text):
        text = re.sub(r"//[^\n]*", "", text)
        text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
        text = re.sub(r"function\b.*?endfunction", "", text, flags=re.S)
        text = re.sub(r"\bpackage \w+\s*;", ";", text)
        for stmt in self._statements(text):
            m = re.match(r"localparam (?:int unsigned|int|logic(?: \[[^\]]*\])?|\w+) (\w+) = (.*)", stmt)
            if m:
                try:
                    self.params[m.group(1)] = self._eval(m.group(2))
                except Exception:
                    pass
                continue
            m = re.match(r"typedef struct packed \{(.*)\} ?(\w+)$", stmt)
            if m:
                decls = [d.strip() for d in m.group(1).split(";") if d.strip()]
                self.types[m.group(2)] = Struct([self._field(d) for d in decls])
                continue
            m = re.match(r"typedef enum (?:logic )?(\[[^\]]*\])? ?\{(.*)\} ?(\w+)$", stmt)
            if m:
                self.types[m.group(3)] = Logic(self._dims(m.group(1) or "[0:0]")[0])
                for item in m.group(2).split(","):
                    key, _, value = item.partition("=")
                    self.params[key.strip()] = self._eval(value) if value else None
                continue
            m = re.match(r"typedef (logic|bit|\w+) ((?:\[[^\]]*\] ?)*)(\w+)$", stmt)
            if m:
                self.types[m.group(3)] = self._type(m.group(1), m.group(2))

    def _field(self, decl):
        decl = decl.strip()
        m = re.match(r"(logic|bit|\w+)( signed)? ((?:\[[^\]]*\] ?)*)(\w+)$", decl)
        assert m, f"cannot parse field '{decl}'"
        return m.group(4), self._type(m.group(1), m.group(3), bool(m.group(2)))

    def __getitem__(self, name):
        return self.types[name]


_default = None


def package():
    global _default
    if _default is None:
        _default = Package()
    return _default


# UNIT SETTINGS
class UnitSettings:
    """A unit settings struct as a set of spans of settings_t.

    The fields of the unit struct carry the names of settings_t fields, and a
    nested struct whose name is not a settings_t field (the hot-tower fields of
    the conditioner) is taken field by field. Spans are (unit shift, bank
    shift, width)."""

    def __init__(self, type_name, pkg=None):
        pkg = pkg or package()
        self.type_name = type_name
        self.bank = pkg["settings_t"]
        unit = pkg[type_name]
        self.width = unit.width
        self.spans = []
        self._map(unit, unit.width)
        assert sum(w for _, _, w in self.spans) == self.width, f"{type_name}: spans do not cover the struct"

    def _map(self, struct, top):
        for name, typ in struct.fields:
            top -= typ.width
            bank_names = {n for n, _ in self.bank.fields}
            if name in bank_names:
                shift, width = self.bank.offset(name)
                assert width == typ.width, f"{self.type_name}.{name}: {typ.width} bits, settings_t has {width}"
                self.spans.append((top, shift, width))
            elif isinstance(typ, Struct):
                self._map(typ, top + typ.width)
            else:
                raise KeyError(f"{self.type_name}.{name} is not a settings_t field")

    def pack(self, bank):
        """One bank of the unit struct, from a Settings object or packed settings_t bits."""
        bits = bank if isinstance(bank, int) else bank.pack()
        assert 0 <= bits < (1 << self.bank.width)
        out = 0
        for unit_shift, bank_shift, width in self.spans:
            out |= ((bits >> bank_shift) & ((1 << width) - 1)) << unit_shift
        return out

    def pack_banks(self, bank0, bank1):
        """Value of a unit port of both banks, bank 1 in the upper half."""
        return (self.pack(bank1) << self.width) | self.pack(bank0)

    def bank_spans(self, value):
        """(bank shift, width, bits) of every span of one bank of the unit struct."""
        return [(bank_shift, width, (value >> unit_shift) & ((1 << width) - 1))
                for unit_shift, bank_shift, width in self.spans]


_units = {}


def unit_settings(type_name):
    if type_name not in _units:
        _units[type_name] = UnitSettings(type_name)
    return _units[type_name]


def pack_unit_banks(type_name, bank0, bank1):
    """Value of a <unit>_settings_t [1:0] port from two model Settings objects."""
    return unit_settings(type_name).pack_banks(bank0, bank1)


def banks_from_units(values):
    """settings_t bits of both banks, put together from the unit ports.

    values maps a unit struct name to the value of its port of both banks.
    Returns the two banks and a list of faults: settings_t bits that no port
    carries, and bits that two ports carry with different values."""
    faults = []
    banks = []
    bank_width = package()["settings_t"].width
    for b in range(2):
        bits = 0
        seen = 0
        for type_name, value in values.items():
            view = unit_settings(type_name)
            one = (value >> (b * view.width)) & ((1 << view.width) - 1)
            for shift, width, part in view.bank_spans(one):
                mask = ((1 << width) - 1) << shift
                if seen & mask and (bits & mask) != (part << shift) & (seen & mask):
                    faults.append(f"bank {b}: {type_name} differs from another port at bit {shift}")
                bits = (bits & ~mask) | (part << shift)
                seen |= mask
        missing = ((1 << bank_width) - 1) & ~seen
        if missing:
            faults.append(f"bank {b}: settings_t bits {missing:#x} reach no port")
        banks.append(bits)
    return banks, faults
