"""Kigoma-DBF register map, from the generated Python register map.

``REGMAP`` holds every register by name (``Register``) and every table
(``Table``). Array registers (``count`` > 1) are named ``NAME[i]``.
"""

import importlib.util
import os

SOURCE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "sw", "kdb_regmap.py")


def load_source(path=SOURCE):
    """The generated register map module, loaded from its file."""
    spec = importlib.util.spec_from_file_location("kdb_regmap", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


class Field:
    def __init__(self, spec):
        self.name = spec["name"]
        self.low = spec["lsb"]
        self.width = spec["width"]
        self.high = self.low + self.width - 1
        self.mask = ((1 << self.width) - 1) << self.low
        self.reset = spec["reset"]
        self.min = spec["min"]
        self.max = spec["max"]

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
    def __init__(self, name, spec):
        self.name = name
        self.offset = spec["offset"]
        self.banks = spec["banks"]
        self.bank_stride = spec["bank_stride"]
        self.entries = spec["entries"]
        self.stride = spec["stride"]
        self.words = list(spec["words"])
        self.bits = (spec["lsb"] + spec["width"] - 1, spec["lsb"])
        self.reset = spec["reset"]


class RegisterMap:
    def __init__(self, path=SOURCE):
        source = load_source(path)
        self.addr_width = source.ADDR_WIDTH
        self.registers = {}
        self.by_offset = {}
        for base_name, spec in source.REGISTERS.items():
            fields = [Field(field) for field in spec["fields"]]
            count = spec["count"]
            for index in range(count):
                name = base_name if count == 1 else f"{base_name}[{index}]"
                offset = spec["offset"] + index * spec["stride"]
                register = Register(name, offset, spec["access"], fields)
                self.registers[name] = register
                self.by_offset[offset] = register
        self.tables = {name: Table(name, spec) for name, spec in source.TABLES.items()}

    def __getitem__(self, name):
        return self.registers[name]

    def addr(self, name):
        return self.registers[name].offset


REGMAP = RegisterMap()
