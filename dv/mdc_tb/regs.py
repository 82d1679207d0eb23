"""Register map of the controller, read from the register description."""

from dataclasses import dataclass
from pathlib import Path

import yaml

REGS_YAML = Path(__file__).resolve().parents[2] / "rtl" / "regs" / "mdc_regs.yaml"


@dataclass(frozen=True)
class Field:
    name: str
    lsb: int
    width: int
    access: str
    reset: int

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    static: bool
    fields: tuple
    secure: bool = False

    def field(self, name):
        for field in self.fields:
            if field.name == name:
                return field
        raise KeyError(f"{self.name} has no field {name}")

    @property
    def reset(self):
        value = 0
        for field in self.fields:
            value |= (field.reset << field.lsb) & field.mask
        return value

    @property
    def readable_mask(self):
        mask = 0
        for field in self.fields:
            if field.access in ("rw", "ro"):
                mask |= field.mask
        return mask

    @property
    def writable_mask(self):
        mask = 0
        for field in self.fields:
            if field.access == "rw":
                mask |= field.mask
        return mask


@dataclass(frozen=True)
class Layout:
    name: str
    opcode: int
    fields: tuple

    def field(self, name):
        for field in self.fields:
            if field.name == name:
                return field
        raise KeyError(f"layout {self.name} has no field {name}")


@dataclass(frozen=True)
class EntryFormat:
    """Entry formats of a register that holds a command, one layout for each opcode."""

    name: str
    register: str
    opcode: Field
    layouts: tuple

    def layout(self, name):
        for layout in self.layouts:
            if layout.name == name:
                return layout
        raise KeyError(f"{self.name} has no layout {name}")

    def by_opcode(self, opcode):
        for layout in self.layouts:
            if layout.opcode == opcode:
                return layout
        return None

    def word(self, opcode):
        """An entry holding only an opcode, which may be one that no layout uses."""
        if opcode >> self.opcode.width:
            raise ValueError(f"{self.name} opcode {opcode} does not fit {self.opcode.width} bits")
        return opcode << self.opcode.lsb

    def pack(self, layout_name, **fields):
        """Build an entry from its layout and field values; unnamed fields are 0."""
        layout = self.layout(layout_name)
        value = self.word(layout.opcode)
        for field_name, field_value in fields.items():
            field = layout.field(field_name)
            if field_value >> field.width:
                raise ValueError(f"{self.name}.{layout_name}.{field_name} = {field_value} "
                                 f"does not fit {field.width} bits")
            value |= field_value << field.lsb
        return value

    def opcode_of(self, value):
        return (value & self.opcode.mask) >> self.opcode.lsb

    def unpack(self, value):
        """Return the layout of an entry, or None for an unused opcode, and its field values."""
        layout = self.by_opcode(self.opcode_of(value))
        if layout is None:
            return None, {}
        return layout, {f.name: (value & f.mask) >> f.lsb for f in layout.fields}


class RegisterMap:
    def __init__(self, path=REGS_YAML):
        with open(path, encoding="utf-8") as stream:
            description = yaml.safe_load(stream)
        self.data_width = description["data_width"]
        self.addr_width = description["addr_width"]
        self.registers = {}
        for entry in description["registers"]:
            fields = tuple(
                Field(f["name"], f["lsb"], f["width"], f["access"], f.get("reset", 0))
                for f in entry["fields"]
            )
            self.registers[entry["name"]] = Register(
                entry["name"], entry["offset"], bool(entry.get("static", False)), fields,
                bool(entry.get("secure", False))
            )
        self.by_offset = {reg.offset: reg for reg in self.registers.values()}
        self.formats = {}
        for entry in description.get("formats", []):
            layouts = tuple(
                Layout(layout["name"], layout["opcode"],
                       tuple(Field(f["name"], f["lsb"], f["width"], "rw", 0) for f in layout["fields"]))
                for layout in entry["layouts"]
            )
            opcode = Field("OPCODE", entry["opcode"]["lsb"], entry["opcode"]["width"], "rw", 0)
            self.formats[entry["name"]] = EntryFormat(entry["name"], entry["register"], opcode, layouts)

    def __getitem__(self, name):
        return self.registers[name]

    def __contains__(self, name):
        return name in self.registers

    def offset(self, name):
        return self.registers[name].offset

    def pack(self, name, **fields):
        """Build a register value from field values; unnamed fields keep their reset value."""
        reg = self.registers[name]
        value = reg.reset
        for field_name, field_value in fields.items():
            field = reg.field(field_name)
            if field_value >> field.width:
                raise ValueError(f"{name}.{field_name} = {field_value} does not fit {field.width} bits")
            value = (value & ~field.mask) | (field_value << field.lsb)
        return value

    def unpack(self, name, value):
        reg = self.registers[name]
        return {f.name: (value & f.mask) >> f.lsb for f in reg.fields}

    def entry(self, format_name, layout_name, **fields):
        """Build a command entry of one of the described entry formats."""
        return self.formats[format_name].pack(layout_name, **fields)

    def get_field(self, name, field_name, value):
        field = self.registers[name].field(field_name)
        return (value & field.mask) >> field.lsb

    def unmapped_offsets(self, count=9):
        """Offsets inside the APB space that no register claims, two of them unaligned."""
        found = []
        candidates = [0x0002, 0x0030, 0x00fc, 0x0107, 0x0180, 0x0214, 0x1000, 0x8000, 0xfff4]
        for offset in candidates:
            if offset not in self.by_offset:
                found.append(offset)
        return found[:count]

    def timing_tck(self):
        """Reset values of every timing register, keyed by name without the T_ prefix."""
        return {
            name[2:]: reg.reset
            for name, reg in self.registers.items()
            if name.startswith("T_")
        }
