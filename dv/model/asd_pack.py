import re
from pathlib import Path

PKG_PATH = Path(__file__).resolve().parents[2] / "rtl" / "asd_pkg.sv"


# TYPE DESCRIPTIONS

class Scalar:
    def __init__(self, width, signed=False, names=None):
        self.width = width
        self.signed = signed
        self.names = names or {}

    def zero(self):
        return 0


class Array:
    """Packed array [n-1:0] of elem; element n-1 is at the MSB end."""

    def __init__(self, elem, count):
        self.elem = elem
        self.count = count
        self.width = elem.width * count

    def zero(self):
        return [self.elem.zero() for _ in range(self.count)]


class Struct:
    """Packed struct; the first member is at the MSB end."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(t.width for _, t in fields)

    def zero(self):
        return {name: t.zero() for name, t in self.fields}

    def field(self, name):
        for field_name, t in self.fields:
            if field_name == name:
                return t
        raise KeyError(f"{self.name} has no field {name}")

    def offset(self, name):
        """LSB position of a top-level field."""
        position = self.width
        for field_name, t in self.fields:
            position -= t.width
            if field_name == name:
                return position
        raise KeyError(f"{self.name} has no field {name}")


# PACK AND UNPACK

def pack(t, value):
    if isinstance(t, Scalar):
        value = int(value)
        low = -(1 << (t.width - 1)) if t.signed else 0
        high = (1 << (t.width - 1)) - 1 if t.signed else (1 << t.width) - 1
        if not low <= value <= high:
            raise ValueError(f"value {value} does not fit {t.width} bits")
        return value & ((1 << t.width) - 1)
    if isinstance(t, Array):
        if len(value) != t.count:
            raise ValueError(f"array of {t.count} given {len(value)} elements")
        bits = 0
        for index in range(t.count - 1, -1, -1):
            bits = (bits << t.elem.width) | pack(t.elem, value[index])
        return bits
    bits = 0
    for name, field_type in t.fields:
        bits = (bits << field_type.width) | pack(field_type, value[name])
    return bits


def unpack(t, bits):
    bits = int(bits)
    if isinstance(t, Scalar):
        bits &= (1 << t.width) - 1
        if t.signed and bits >> (t.width - 1):
            bits -= 1 << t.width
        return bits
    if isinstance(t, Array):
        mask = (1 << t.elem.width) - 1
        return [unpack(t.elem, (bits >> (index * t.elem.width)) & mask)
                for index in range(t.count)]
    value = {}
    position = t.width
    for name, field_type in t.fields:
        position -= field_type.width
        value[name] = unpack(field_type, (bits >> position) & ((1 << field_type.width) - 1))
    return value


def to_hex(t, value):
    return format(pack(t, value), f"0{(t.width + 3) // 4}x")


def from_hex(t, text):
    return unpack(t, int(text, 16))


# PACKAGE READER

def _parse_literal(text):
    text = text.replace("_", "")
    match = re.fullmatch(r"(\d*)'([sS]?)([hdbo])([0-9a-fA-FxXzZ]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(3)]
        return int(match.group(4), base)
    return None


class Package:
    def __init__(self, path=PKG_PATH):
        self.params = {}
        self.types = {
            "logic": Scalar(1),
            "bit": Scalar(1),
            "int": Scalar(32, True),
        }
        self.enums = {}
        self._read(Path(path).read_text())

    def _eval(self, expr):
        expr = expr.strip()
        literal = _parse_literal(expr)
        if literal is not None:
            return literal
        if expr == "'1":
            return None
        expr = re.sub(r"\$clog2", "_clog2", expr)
        expr = re.sub(r"(?<![/])/(?!/)", "//", expr)
        names = dict(self.params)
        names["_clog2"] = lambda v: max(0, (int(v) - 1).bit_length())
        return int(eval(expr, {"__builtins__": {}}, names))

    def _dims(self, text):
        dims = []
        for high, low in re.findall(r"\[([^\]:]+):([^\]]+)\]", text):
            dims.append(self._eval(high) - self._eval(low) + 1)
        return dims

    def _type(self, base, signed, dims_text):
        if base in self.types:
            t = self.types[base]
        else:
            raise KeyError(f"unknown type {base}")
        dims = self._dims(dims_text)
        if base in ("logic", "bit") and dims:
            t = Scalar(dims[-1], signed)
            dims = dims[:-1]
        elif base in ("logic", "bit"):
            t = Scalar(1, signed)
        for count in reversed(dims):
            t = Array(t, count)
        return t

    def _declaration(self, text):
        match = re.fullmatch(r"(\w+)\s*(signed|unsigned)?\s*((?:\[[^\]]+\]\s*)*)(\w+)", text.strip())
        if not match:
            raise ValueError(f"cannot read declaration: {text}")
        base, signing, dims_text, name = match.groups()
        return name, self._type(base, signing == "signed", dims_text)

    def _read(self, source):
        source = re.sub(r"/\*.*?\*/", "", source, flags=re.S)
        source = re.sub(r"//[^\n]*", "", source)
        source = re.sub(r"\bfunction\b.*?\bendfunction\b", "", source, flags=re.S)
        body = source[source.index(";") + 1:source.rindex("endpackage")]

        pattern = re.compile(
            r"typedef\s+(struct\s+packed|enum\s+[^{]*)\s*\{(.*?)\}\s*(\w+)\s*;"
            r"|typedef\s+([^;{]+);"
            r"|localparam\s+([^;]+);",
            re.S)
        for match in pattern.finditer(body):
            if match.group(1):
                kind, inner, name = match.group(1), match.group(2), match.group(3)
                if kind.startswith("struct"):
                    fields = [self._declaration(line) for line in inner.split(";") if line.strip()]
                    self.types[name] = Struct(name, fields)
                else:
                    base = kind[len("enum"):].strip()
                    width_type = self._type(*self._split_base(base))
                    names = {}
                    for item in inner.split(","):
                        label, value = item.split("=")
                        names[label.strip()] = self._eval(value)
                        self.params[label.strip()] = names[label.strip()]
                    self.types[name] = Scalar(width_type.width, False, names)
                    self.enums[name] = names
            elif match.group(4):
                name, t = self._declaration(match.group(4))
                self.types[name] = t
            else:
                text = match.group(5)
                head, value = text.split("=", 1)
                name = head.split()[-1]
                evaluated = self._eval(value)
                if evaluated is None:
                    width = self._dims(head)
                    evaluated = (1 << self._eval_width(head)) - 1 if width else 1
                self.params[name] = evaluated

    def _eval_width(self, head):
        dims = self._dims(head)
        width = 1
        for count in dims:
            width *= count
        return width

    @staticmethod
    def _split_base(text):
        match = re.fullmatch(r"(\w+)\s*(signed)?\s*((?:\[[^\]]+\]\s*)*)", text.strip())
        return match.group(1), match.group(2) == "signed", match.group(3)

    def __getitem__(self, name):
        return self.types[name]


_PACKAGE = None


def package():
    global _PACKAGE
    if _PACKAGE is None:
        _PACKAGE = Package()
    return _PACKAGE


def param(name):
    return package().params[name]


RECORDS = ("qr_in_t", "chan_group_t", "job_t", "pe_start_t", "result_t",
           "llr_word_t", "erasure_t", "sym_cfg_t", "chan_desc_t",
           "re_rec_t", "re_slot_t", "sym_entry_t")
