"""Message header words packed from the interface specification's table, apart from atl_defs."""

from dataclasses import dataclass

from atl_defs import Header

# Interface specification, section Message header: (field, high bit, low bit)
WIRE_LAYOUT = (
    ("type", 2, 0),
    ("tag", 11, 3),
    ("gen", 15, 12),
    ("session", 19, 16),
    ("src", 29, 20),
    ("dst", 39, 30),
    ("class", 41, 40),
    ("len", 43, 42),
    ("status", 45, 44),
    ("marker", 47, 46),
    ("prot", 50, 48),
    ("reserved", 63, 51),
    ("addr", 127, 64),
)
WIRE_BITS = 128


def field_mask(name):
    for field_name, high, low in WIRE_LAYOUT:
        if field_name == name:
            return ((1 << (high - low + 1)) - 1) << low
    raise KeyError(name)


def wire_word(**fields):
    """The 128-bit header with every field of the table given by name."""
    missing = {name for name, _, _ in WIRE_LAYOUT} - set(fields)
    unknown = set(fields) - {name for name, _, _ in WIRE_LAYOUT}
    if missing or unknown:
        raise ValueError(f"header fields missing {sorted(missing)}, unknown {sorted(unknown)}")
    word = 0
    for name, high, low in WIRE_LAYOUT:
        value = int(fields[name])
        if not 0 <= value < (1 << (high - low + 1)):
            raise ValueError(f"{name}={value:#x} does not fit bits {high}:{low}")
        word |= value << low
    return word


def wire_fields(word):
    return {name: (int(word) >> low) & ((1 << (high - low + 1)) - 1) for name, high, low in WIRE_LAYOUT}


def header_word(header, reserved=0):
    """The wire word of an atl_defs header, field by field from the table above."""
    return wire_word(type=header.mtype, tag=header.tag, gen=header.gen, session=header.session, src=header.src,
                     dst=header.dst, **{"class": header.tclass}, len=header.len, status=header.status,
                     marker=header.marker, prot=header.prot, reserved=reserved, addr=header.addr)


def differences(seen, expected, ignore=()):
    """Fields in which two words differ, as text, leaving out the fields named in ignore."""
    seen_fields, expected_fields = wire_fields(seen), wire_fields(expected)
    return [f"{name} {seen_fields[name]:#x} instead of {expected_fields[name]:#x}"
            for name, _, _ in WIRE_LAYOUT if name not in ignore and seen_fields[name] != expected_fields[name]]


@dataclass(frozen=True)
class WireHeader(Header):
    """A header that the link model drives as this table packs it, reserved bits included."""

    reserved: int = 0

    def pack(self):
        return header_word(self, self.reserved)
