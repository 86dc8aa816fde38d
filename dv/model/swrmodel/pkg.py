"""Constants, enumerations and record layouts read from the shared packages"""

import os
import re

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
PKG_DIR = os.path.join(ROOT, "rtl", "pkg")

_PARAM = re.compile(r"localparam\s+(?:int\s+unsigned\s+|int\s+)?(\w+)\s*=\s*([^;]+);")
_ENUM = re.compile(r"typedef\s+enum\s+logic\s*(\[[^\]]+\])?\s*\{([^}]*)\}\s*(\w+)\s*;", re.S)
_STRUCT = re.compile(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;", re.S)
_TYPEDEF = re.compile(r"typedef\s+logic\s*(?:signed\s*)?(\[[^\]]+\])\s*(\w+)\s*;")
_MEMBER = re.compile(r"^\s*(\w+)(\s+signed)?\s*((?:\[[^\]]+\]\s*)*)\s*(\w+)\s*;\s*$")


class Field:
    def __init__(self, name, width, lsb, signed):
        self.name = name
        self.width = width
        self.lsb = lsb
        self.signed = signed

    def __repr__(self):
        return f"Field({self.name}, {self.width}, lsb={self.lsb})"


class Struct:
    """A packed struct: the first member is the most significant"""

    def __init__(self, name, fields):
        self.name = name
        self.fields = {f.name: f for f in fields}
        self.order = [f.name for f in fields]
        self.width = sum(f.width for f in fields)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            field = self.fields[name]
            word |= (int(value) & ((1 << field.width) - 1)) << field.lsb
        return word

    def unpack(self, word):
        out = {}
        for name in self.order:
            field = self.fields[name]
            value = (word >> field.lsb) & ((1 << field.width) - 1)
            if field.signed and value >> (field.width - 1):
                value -= 1 << field.width
            out[name] = value
        return out


class Package:
    def __init__(self, *paths):
        self.params = {}
        self.enums = {}
        self.enum_width = {}
        self.types = {}
        self.structs = {}
        for path in paths:
            with open(path, encoding="utf-8") as handle:
                self._read(handle.read())

    def _eval(self, text):
        text = text.strip()
        text = re.sub(r"(\d+)'[dD](\d+)", r"\2", text)
        text = re.sub(r"(\d+)'[bB]([01_]+)", lambda m: str(int(m.group(2).replace("_", ""), 2)), text)
        text = re.sub(r"(\d+)'[hH]([0-9a-fA-F_]+)", lambda m: str(int(m.group(2).replace("_", ""), 16)), text)
        text = text.replace("$clog2", "_clog2")
        names = dict(self.params)
        names["_clog2"] = lambda value: max(0, (int(value) - 1).bit_length())
        return int(eval(text, {"__builtins__": {}}, names))

    def _range_width(self, ranges):
        width = 1
        for high, low in re.findall(r"\[([^:\]]+):([^\]]+)\]", ranges):
            width *= abs(self._eval(high) - self._eval(low)) + 1
        return width

    def _read(self, text):
        text = re.sub(r"//[^\n]*", "", text)
        for match in re.finditer(r"localparam[^;]*;|typedef[^;]*\{[^}]*\}\s*\w+\s*;|typedef[^;{]*;", text, re.S):
            chunk = match.group(0)
            param = _PARAM.match(chunk)
            if param:
                self.params[param.group(1)] = self._eval(param.group(2))
                continue
            enum = _ENUM.match(chunk)
            if enum:
                width = self._range_width(enum.group(1) or "")
                members = {}
                for item in enum.group(2).split(","):
                    name, _, value = item.partition("=")
                    members[name.strip()] = self._eval(value)
                    self.params[name.strip()] = members[name.strip()]
                self.enums[enum.group(3)] = members
                self.types[enum.group(3)] = (width, False)
                continue
            struct = _STRUCT.match(chunk)
            if struct:
                self._struct(struct.group(2), struct.group(1))
                continue
            typedef = _TYPEDEF.match(chunk)
            if typedef:
                self.types[typedef.group(2)] = (self._range_width(typedef.group(1)),
                                                "signed" in chunk)

    def _struct(self, name, body):
        members = []
        for line in body.split(";"):
            line = line.strip()
            if not line:
                continue
            match = _MEMBER.match(line + ";")
            if not match:
                raise ValueError(f"cannot read member '{line}' of {name}")
            kind, signed, ranges, member = match.groups()
            if kind == "logic":
                width = self._range_width(ranges)
                is_signed = bool(signed)
            else:
                base, base_signed = self.types[kind]
                width = base * self._range_width(ranges)
                is_signed = base_signed
            members.append((member, width, is_signed))
        fields = []
        lsb = sum(width for _, width, _ in members)
        for member, width, is_signed in members:
            lsb -= width
            fields.append(Field(member, width, lsb, is_signed))
        self.structs[name] = Struct(name, fields)
        self.types[name] = (self.structs[name].width, False)


SWR = Package(os.path.join(PKG_DIR, "swr_pkg.sv"), os.path.join(PKG_DIR, "swr_cfg_pkg.sv"))
P = SWR.params

_RESET = re.compile(r"localparam\s+logic\s*\[[^\]]+\]\s*(\w+)_RESET\s*=\s*([^;]+);")


def _register_resets(path):
    """Reset values of the register fields, from the register package's NAME_RESET constants"""
    with open(path, encoding="utf-8") as handle:
        text = re.sub(r"//[^\n]*", "", handle.read())
    return {name: SWR._eval(value) for name, value in _RESET.findall(text)}


RESETS = _register_resets(os.path.join(PKG_DIR, "swr_reg_pkg.sv"))


def struct(name):
    return SWR.structs[name]


def enum(name):
    return SWR.enums[name]
