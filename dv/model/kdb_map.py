"""Kigoma-DBF register map, read from the register map source.

``REGMAP`` holds every register by name (``Register``) and every table
(``Table``). Array registers (``count`` > 1) are named ``NAME[i]``.
"""

import os

import yaml

SOURCE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "sw", "kdb_regmap.yaml")


def _bits(text):
    high, low = (int(part) for part in str(text).split(":"))
    return high, low


class Field:
    def __init__(self, spec):
        self.name = spec["name"]
        self.high, self.low = _bits(spec["bits"])
        self.width = self.high - self.low + 1
        self.mask = ((1 << self.width) - 1) << self.low
        self.reset = spec.get("reset", 0)
        self.min = spec.get("min")
        self.max = spec.get("max")

    def get(self, value):
        return (value >> self.low) & ((1 << self.width) - 1)

    def put(self, value, field_value):
        return (value & ~self.mask) | ((field_value << self.low) & self.mask)


class Register:
    def __init__(self, name, offset, access, fields):
        self.name = name
        self.offset = offset
        self.access = access
        self.fields = {field.name: field for field in fields}
        self.mask = 0
        for field in fields:
            self.mask |= field.mask

    def reset_value(self):
        value = 0
        for field in self.fields.values():
            if isinstance(field.reset, int):
                value = field.put(value, field.reset)
        return value


class Table:
    def __init__(self, spec):
        self.name = spec["name"]
        self.offset = spec["offset"]
        self.banks = spec.get("banks", 1)
        self.bank_stride = spec.get("bank_stride", 0)
        self.entries = spec["entries"]
        self.stride = spec["stride"]
        self.words = [word["name"] for word in spec.get("words", [])] or ["value"]
        self.bits = _bits(spec["bits"]) if "bits" in spec else (31, 0)
        self.reset = spec.get("reset", 0)


class RegisterMap:
    def __init__(self, path=SOURCE):
        with open(path, encoding="utf-8") as handle:
            source = yaml.safe_load(handle)
        self.addr_width = source["addr_width"]
        self.registers = {}
        self.by_offset = {}
        for spec in source["registers"]:
            fields = [Field(field) for field in spec["fields"]]
            count = spec.get("count", 1)
            for index in range(count):
                name = spec["name"] if count == 1 else f"{spec['name']}[{index}]"
                offset = spec["offset"] + index * spec.get("stride", 0)
                register = Register(name, offset, spec["access"], fields)
                self.registers[name] = register
                self.by_offset[offset] = register
        self.tables = {spec["name"]: Table(spec) for spec in source["tables"]}

    def __getitem__(self, name):
        return self.registers[name]

    def addr(self, name):
        return self.registers[name].offset


REGMAP = RegisterMap()
