import os
import re

import pytest

import bnt_model as bm
import long_case

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")
SPEC = os.path.join(ROOT, "doc", "interface.rst")
HEADER = os.path.join(ROOT, "sw", "bnt_regs.h")
TB_DIR = os.path.join(ROOT, "dv", "tb")

WORD_MASK = 0xFFFFFFFF
ACCESS_TYPES = {"RO", "RW", "WO", "W1C"}


class ParseError(Exception):
    pass


# specification text

def read_sections(path):
    """Section title -> lines, for the titles underlined with dashes."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    sections = {}
    title = None
    for number, line in enumerate(lines):
        if number + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[number + 1]) and line.strip():
            title = line.strip()
            sections[title] = []
        elif title is not None and not re.fullmatch(r"-{3,}", line):
            sections[title].append(line)
    return sections


def list_tables(lines):
    """Rows of every list-table in the lines, each row a list of cell texts."""
    tables = []
    rows = None
    for line in lines:
        if line.strip().startswith(".. list-table::"):
            rows = []
            tables.append(rows)
            continue
        if rows is None:
            continue
        row_start = re.match(r"^   \* - (.*)$", line)
        cell_start = re.match(r"^     - (.*)$", line)
        continuation = re.match(r"^       (\S.*)$", line)
        if row_start:
            rows.append([row_start.group(1).strip()])
        elif cell_start and rows:
            rows[-1].append(cell_start.group(1).strip())
        elif continuation and rows:
            rows[-1][-1] += " " + continuation.group(1).strip()
        elif line.strip() and not line.startswith("   :"):
            rows = None
    return tables


def table_with_header(tables, first_cells):
    for table in tables:
        if table and table[0][: len(first_cells)] == first_cells:
            return table[1:]
    raise ParseError("no table headed %s" % first_cells)


def plain(text):
    return text.replace("``", "")


def bit_range(text):
    """'7:0' or '4' as (lsb, width)."""
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text.strip())
    if not match:
        raise ParseError("not a bit range: %r" % text)
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) is not None else high
    if low > high:
        raise ParseError("bit range %r runs upwards" % text)
    return low, high - low + 1


WHOLE_WORD = {
    "block identifier and version",
    "status word of the most recently completed job",
    "jobs completed",
}


def register_fields(name, text):
    """Fields of one register as name -> (lsb, width). Unnamed fields take the register's name."""
    text = plain(text)
    bracketed = re.findall(r"\[(\d+(?::\d+)?)\]\s*([A-Z][A-Z0-9_]*)?", text)
    if bracketed:
        fields = {}
        for bits, field_name in bracketed:
            fields[field_name or name] = bit_range(bits)
        return fields
    match = re.match(r"ring base address bits (\d+):(\d+), bits (\d+):0 read zero$", text)
    if match and name.endswith("_LO"):
        return {name: (int(match.group(2)), 32 - int(match.group(2)))}
    if re.search(r"bits (31:0|63:32)$", text) or text in WHOLE_WORD:
        return {name: (0, 32)}
    raise ParseError("fields of %s not understood: %r" % (name, text))


def load_spec():
    sections = read_sections(SPEC)
    for title in ("Registers", "Descriptor format", "Job outcomes"):
        if title not in sections:
            raise ParseError("no section %s" % title)

    registers = {}
    for row in table_with_header(list_tables(sections["Registers"]), ["Offset", "Name", "Access", "Reset", "Fields"]):
        if len(row) != 5:
            raise ParseError("register row %s" % row)
        offset, name, access, reset, fields = row
        name = plain(name)
        if access not in ACCESS_TYPES:
            raise ParseError("access %s of %s" % (access, name))
        if reset != "build":
            reset = int(reset, 0)
        registers[name] = {
            "offset": int(offset, 16),
            "access": access,
            "reset": reset,
            "fields": register_fields(name, fields),
        }

    outcome_lines = sections["Job outcomes"]
    status_fields = {}
    for row in table_with_header(list_tables(outcome_lines), ["Bits", "Field", "Description"]):
        status_fields[row[1]] = bit_range(row[0])
    codes = {}
    for row in table_with_header(list_tables(outcome_lines), ["CODE", "Outcome", "Cause", "Destination"]):
        codes[row[1]] = int(row[0])

    descriptor = {}
    descriptor_ctrl = {}
    opcodes = {}
    for row in table_with_header(list_tables(sections["Descriptor format"]), ["Bytes", "Field", "Description"]):
        match = re.fullmatch(r"(\d+) to (\d+)", row[0])
        if not match:
            raise ParseError("descriptor bytes %r" % row[0])
        first, last = int(match.group(1)), int(match.group(2))
        descriptor[plain(row[1])] = (first, last - first + 1)
        if plain(row[1]) == "CTRL":
            for bits, field_name in re.findall(r"\[(\d+(?::\d+)?)\]\s*([A-Z][A-Z0-9_]*)", row[2]):
                descriptor_ctrl[field_name] = bit_range(bits)
            listed = re.search(r"OPCODE \(([^)]*)\)", row[2])
            if not listed:
                raise ParseError("opcode values not found")
            for value, op_name in re.findall(r"(\d+) (\w+)", listed.group(1)):
                opcodes[op_name] = int(value)

    resp = {}
    for row in table_with_header(list_tables(outcome_lines), ["Bits", "Field", "Description"]):
        if row[1] == "RESP":
            for value, resp_name in re.findall(r"(\d+) (SLVERR|DECERR)", row[2]):
                resp[resp_name] = int(value)

    qerr_channels = {}
    for row in table_with_header(list_tables(sections["Registers"]), ["Offset", "Name", "Access", "Reset", "Fields"]):
        if plain(row[1]) == "QERR_INFO":
            match = re.search(r"CHANNEL \((\d) descriptor fetch, (\d) status write\)", row[4])
            if not match:
                raise ParseError("QERR_INFO channel values not found")
            qerr_channels = {"FETCH": int(match.group(1)), "STATUS": int(match.group(2))}

    return {
        "registers": registers,
        "status_fields": status_fields,
        "codes": codes,
        "descriptor": descriptor,
        "descriptor_ctrl": descriptor_ctrl,
        "opcodes": opcodes,
        "resp": resp,
        "qerr_channels": qerr_channels,
    }


# header and testbench

def load_header():
    defines = {}
    with open(HEADER) as handle:
        for line in handle:
            match = re.match(r"#define\s+(BNT_\w+)\s+(\S+)\s*$", line)
            if not match or match.group(1) == "BNT_REGS_H":
                continue
            value = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u", match.group(2))
            if not value:
                raise ParseError("define %s: value %r not understood" % (match.group(1), match.group(2)))
            defines[match.group(1)] = int(value.group(1), 0)
    return defines


def load_tb_constants():
    constants = {}
    for name in sorted(os.listdir(TB_DIR)):
        if not name.endswith(".sv"):
            continue
        with open(os.path.join(TB_DIR, name)) as handle:
            for line in handle:
                match = re.match(r"\s*localparam\s+(?:logic\s*\[[^\]]*\]|int(?: unsigned)?)\s+(\w+)\s*=\s*(.+);", line)
                if not match:
                    continue
                value = match.group(2).strip()
                sized = re.fullmatch(r"\d+'([hdb])([0-9a-fA-F_]+)", value)
                if sized:
                    number = int(sized.group(2).replace("_", ""), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
                elif re.fullmatch(r"\d+", value):
                    number = int(value)
                else:
                    continue
                constants.setdefault(match.group(1), {})[name] = number
    return constants


@pytest.fixture(scope="module")
def spec():
    return load_spec()


@pytest.fixture(scope="module")
def header():
    return load_header()


def mask_of(lsb, width):
    return ((1 << width) - 1) << lsb


# the specification alone

def test_spec_tables_are_complete(spec):
    registers = spec["registers"]
    assert len(registers) >= 30
    offsets = [entry["offset"] for entry in registers.values()]
    assert len(set(offsets)) == len(offsets), "two registers at one offset"
    assert all(offset % 4 == 0 and offset < 1 << 12 for offset in offsets)
    for name, entry in registers.items():
        spans = sorted(entry["fields"].values())
        assert spans, name
        for (lsb, width), (next_lsb, _) in zip(spans, spans[1:]):
            assert lsb + width <= next_lsb, "fields of %s overlap" % name
        assert spans[-1][0] + spans[-1][1] <= 32, name
        if isinstance(entry["reset"], int):
            fields = 0
            for lsb, width in spans:
                fields |= mask_of(lsb, width)
            assert entry["reset"] & ~fields == 0, "reset value of %s sets reserved bits" % name
    assert set(spec["codes"]) == {"DONE", "BAD_ROOT", "NON_CANONICAL", "AXI_ERROR", "ABORTED", "BAD_DESC"}
    assert len(set(spec["codes"].values())) == len(spec["codes"])
    assert set(spec["status_fields"]) == {"CODE", "CHANNEL", "RESP", "reserved", "INDEX"}
    assert sum(width for _, width in spec["status_fields"].values()) == 32
    covered = sum(length for _, length in spec["descriptor"].values())
    assert covered == bm.DESC_BYTES
    assert set(spec["descriptor_ctrl"]) == {"OPCODE", "COSET", "LAYOUT", "LOG_N", "IRQ"}
    assert spec["opcodes"] == {"forward": 0, "inverse": 1, "pointwise": 2, "reserved": 3}
    assert spec["resp"] == {"SLVERR": 2, "DECERR": 3}
    assert spec["qerr_channels"] == {"FETCH": 0, "STATUS": 1}


def test_counter_halves_are_adjacent(spec):
    registers = spec["registers"]
    for name, entry in registers.items():
        if name.endswith("_LO") and name[:-3] + "_HI" in registers:
            assert registers[name[:-3] + "_HI"]["offset"] == entry["offset"] + 4, name


# C header

# specification field to its shift and mask defines, with no shift for a single bit
HEADER_FIELDS = {
    ("CAPS", "LANES"): ("BNT_CAPS_LANES_SHIFT", "BNT_CAPS_LANES_MASK"),
    ("CAPS", "LOG_ONCHIP"): ("BNT_CAPS_LOG_ONCHIP_SHIFT", "BNT_CAPS_LOG_ONCHIP_MASK"),
    ("CAPS", "MAX_LOG_N"): ("BNT_CAPS_MAX_LOG_N_SHIFT", "BNT_CAPS_MAX_LOG_N_MASK"),
    ("FIELD", "FIELD_W"): ("BNT_FIELD_WIDTH_SHIFT", "BNT_FIELD_WIDTH_MASK"),
    ("CTRL", "ENABLE"): (None, "BNT_CTRL_ENABLE"),
    ("CTRL", "ABORT"): (None, "BNT_CTRL_ABORT"),
    ("STATUS", "BUSY"): (None, "BNT_STATUS_BUSY"),
    ("STATUS", "QUEUE_ERROR"): (None, "BNT_STATUS_QUEUE_ERROR"),
    ("STATUS", "JOBS"): ("BNT_STATUS_JOBS_SHIFT", "BNT_STATUS_JOBS_MASK"),
    ("RING_BASE_LO", "RING_BASE_LO"): (None, "BNT_RING_BASE_LO_MASK"),
    ("RING_SIZE", "RING_SIZE"): (None, "BNT_RING_INDEX_MASK"),
    ("RING_HEAD", "RING_HEAD"): (None, "BNT_RING_INDEX_MASK"),
    ("RING_TAIL", "RING_TAIL"): (None, "BNT_RING_INDEX_MASK"),
    ("LAST_INDEX", "LAST_INDEX"): (None, "BNT_RING_INDEX_MASK"),
    ("IRQ_STATUS", "JOB_DONE"): (None, "BNT_IRQ_JOB_DONE"),
    ("IRQ_STATUS", "JOB_ERROR"): (None, "BNT_IRQ_JOB_ERROR"),
    ("IRQ_STATUS", "QUEUE_ERROR"): (None, "BNT_IRQ_QUEUE_ERROR"),
    ("IRQ_ENABLE", "IRQ_ENABLE"): (None, "BNT_IRQ_ALL"),
    ("QERR_INFO", "CHANNEL"): (None, "BNT_QERR_CHANNEL"),
    ("QERR_INFO", "RESP"): ("BNT_QERR_RESP_SHIFT", "BNT_QERR_RESP_MASK"),
    ("QERR_INFO", "QERR_INFO"): ("BNT_QERR_INDEX_SHIFT", "BNT_QERR_INDEX_MASK"),
    ("PERF_CTRL", "CLEAR"): (None, "BNT_PERF_CTRL_CLEAR"),
}

HEADER_STATUS_FIELDS = {
    "CODE": ("BNT_JOB_CODE_SHIFT", "BNT_JOB_CODE_MASK"),
    "CHANNEL": (None, "BNT_JOB_CHANNEL"),
    "RESP": ("BNT_JOB_RESP_SHIFT", "BNT_JOB_RESP_MASK"),
    "INDEX": ("BNT_JOB_INDEX_SHIFT", "BNT_JOB_INDEX_MASK"),
}

HEADER_CTRL_FIELDS = {
    "OPCODE": ("BNT_DESC_OPCODE_SHIFT", "BNT_DESC_OPCODE_MASK"),
    "COSET": (None, "BNT_DESC_COSET"),
    "LAYOUT": (None, "BNT_DESC_LAYOUT_BITREV"),
    "LOG_N": ("BNT_DESC_LOG_N_SHIFT", "BNT_DESC_LOG_N_MASK"),
    "IRQ": (None, "BNT_DESC_IRQ"),
}


def check_field(header, names, lsb, width, label):
    shift, mask = names
    assert mask in header, "%s: no %s" % (label, mask)
    assert header[mask] == mask_of(lsb, width), "%s: %s is %#x, the specification gives bits %d:%d" % (
        label, mask, header[mask], lsb + width - 1, lsb)
    if shift is not None:
        assert header.get(shift) == lsb, "%s: %s" % (label, shift)


def test_header_offsets(spec, header):
    registers = spec["registers"]
    for name, entry in registers.items():
        assert header.get("BNT_" + name) == entry["offset"], "offset of %s" % name
    offsets = {name for name in header if name[4:] in registers}
    with open(HEADER) as handle:
        text = handle.read()
    block = text.split("/* register offsets */", 1)[1].split("\n\n", 1)[0]
    listed = set(re.findall(r"#define\s+(BNT_\w+)", block))
    assert listed == offsets, "header offsets not in the specification: %s" % sorted(listed - offsets)


def test_header_fields(spec, header):
    registers = spec["registers"]
    named = set()
    for (register, field_name), names in HEADER_FIELDS.items():
        assert field_name in registers[register]["fields"], "%s.%s is not in the specification" % (register, field_name)
        lsb, width = registers[register]["fields"][field_name]
        check_field(header, names, lsb, width, "%s.%s" % (register, field_name))
        named.add((register, field_name))
    for register, entry in registers.items():
        if entry["fields"] == {register: (0, 32)}:
            continue
        for field_name in entry["fields"]:
            assert (register, field_name) in named, "no header define for %s.%s" % (register, field_name)


def test_header_values(spec, header):
    assert header["BNT_ID_VALUE"] == spec["registers"]["ID"]["reset"]
    for name, (lsb, width) in spec["status_fields"].items():
        if name != "reserved":
            check_field(header, HEADER_STATUS_FIELDS[name], lsb, width, "status word %s" % name)
    for name, (lsb, width) in spec["descriptor_ctrl"].items():
        check_field(header, HEADER_CTRL_FIELDS[name], lsb, width, "descriptor CTRL.%s" % name)
    for name, code in spec["codes"].items():
        assert header.get("BNT_JOB_" + name) == code, name
    for name, value in spec["opcodes"].items():
        if name != "reserved":
            assert header.get("BNT_OP_" + name.upper()) == value, name
    for name, value in spec["resp"].items():
        assert header.get("BNT_RESP_" + name) == value, name
    assert header["BNT_QERR_CHANNEL_FETCH"] == spec["qerr_channels"]["FETCH"]
    assert header["BNT_QERR_CHANNEL_STATUS"] == spec["qerr_channels"]["STATUS"]
    assert header["BNT_JOB_CHANNEL_READ"] == 0 and header["BNT_JOB_CHANNEL_WRITE"] == 1
    assert header["BNT_DESC_BYTES"] == sum(length for _, length in spec["descriptor"].values())
    assert header["BNT_RING_ALIGN"] == header["BNT_DESC_BYTES"]
    assert header["BNT_ELEMENT_BYTES"] == bm.SLOT_BYTES
    assert header["BNT_DATA_ALIGN"] == bm.BEAT_BYTES
    assert header["BNT_FOUR_STEP_ALIGN"] == 256


def test_header_descriptor_struct(spec):
    """The struct members in order, with their sizes, against the descriptor table."""
    with open(HEADER) as handle:
        text = handle.read()
    body = re.search(r"struct bnt_desc \{(.*?)\};", text, re.S)
    assert body, "no struct bnt_desc"
    sizes = {"uint32_t": 4, "uint64_t": 8}
    position = 0
    members = {}
    for kind, member, count in re.findall(r"(uint\d+_t)\s+(\w+)(?:\[(\d+)\])?;", body.group(1)):
        length = sizes[kind] * int(count or 1)
        members[member.upper()] = (position, length)
        position += length
    assert position == bm.DESC_BYTES
    for name, span in spec["descriptor"].items():
        if name == "reserved":
            continue
        assert members.get(name) == span, "descriptor %s" % name


# model

def test_model_offsets_and_codes(spec):
    for name, entry in spec["registers"].items():
        assert getattr(bm, "REG_" + name) == entry["offset"], name
    model_offsets = {value for key, value in vars(bm).items() if key.startswith("REG_")}
    assert model_offsets == {entry["offset"] for entry in spec["registers"].values()}
    for name, code in spec["codes"].items():
        assert getattr(bm, name) == code, name
    for name, value in spec["opcodes"].items():
        assert getattr(bm, "OP_" + name.upper()) == value, name
    for name, value in spec["resp"].items():
        assert getattr(bm, "RESP_" + name) == value, name
    assert bm.ID_VALUE == spec["registers"]["ID"]["reset"]
    irq = spec["registers"]["IRQ_STATUS"]["fields"]
    for name in ("JOB_DONE", "JOB_ERROR", "QUEUE_ERROR"):
        assert getattr(bm, "IRQ_" + name) == 1 << irq[name][0] and irq[name][1] == 1, name
    assert bm.DESC_BYTES == sum(length for _, length in spec["descriptor"].values())
    assert long_case.PERF_SCALE_OPS_LO == spec["registers"]["PERF_SCALE_OPS_LO"]["offset"]


def test_model_status_word(spec):
    fields = spec["status_fields"]
    ones = {name: (1 << width) - 1 for name, (_, width) in fields.items()}
    word = bm.pack_status(ones["CODE"], ones["CHANNEL"], ones["RESP"], ones["INDEX"])
    expected = 0
    for name in ("CODE", "CHANNEL", "RESP", "INDEX"):
        expected |= mask_of(*fields[name])
    assert word == expected
    for name, key in (("CODE", "code"), ("CHANNEL", "channel"), ("RESP", "resp"), ("INDEX", "index"), ("reserved", "reserved")):
        assert bm.unpack_status(mask_of(*fields[name]))[key] == ones[name], name


def test_model_descriptor(spec):
    ctrl = spec["descriptor_ctrl"]
    desc = bm.Descriptor(opcode=3, log_n=(1 << ctrl["LOG_N"][1]) - 1, coset=1, layout=1, irq=1)
    expected = 0
    for lsb, width in ctrl.values():
        expected |= mask_of(lsb, width)
    assert desc.ctrl == expected
    for name, (lsb, width) in ctrl.items():
        assert bm.Descriptor.unpack(mask_of(lsb, width).to_bytes(4, "little") + bytes(124)).ctrl == mask_of(lsb, width), name

    values = {"STATUS": 0x11, "ERR_ADDR": 0x22, "SRC": 0x33, "DST": 0x44, "SRC2": 0x55, "ROOT": 0x66, "COSET_GEN": 0x77}
    desc = bm.Descriptor(status=values["STATUS"], err_addr=values["ERR_ADDR"], src=values["SRC"], dst=values["DST"],
                         src2=values["SRC2"], root=values["ROOT"], coset_gen=values["COSET_GEN"],
                         reserved=bytes([0x88]) * 24)
    data = desc.pack()
    for name, (first, length) in spec["descriptor"].items():
        if name == "CTRL":
            continue
        value = 0x88 if name == "reserved" else values[name]
        expected = bytes([value]) * length if name == "reserved" else value.to_bytes(length, "little")
        assert data[first : first + length] == expected, name


BUILD = (2, 6, 16)


def model_block():
    lanes, log_onchip, field_w = BUILD
    return bm.Block(lanes, log_onchip, field_w, bm.MODULI[field_w])


def test_model_reset_values(spec):
    block = model_block()
    for name, entry in spec["registers"].items():
        value = block.register(entry["offset"])
        if entry["reset"] == "build":
            continue
        assert value == entry["reset"], name
    lanes, log_onchip, field_w = BUILD
    caps = spec["registers"]["CAPS"]["fields"]
    value = block.register(bm.REG_CAPS)
    read = {name: value >> lsb & (1 << width) - 1 for name, (lsb, width) in caps.items()}
    assert read == {"LANES": lanes, "LOG_ONCHIP": log_onchip, "MAX_LOG_N": bm.default_max_log_n(log_onchip, 12)}
    lsb, width = spec["registers"]["FIELD"]["fields"]["FIELD_W"]
    assert block.register(bm.REG_FIELD) >> lsb & (1 << width) - 1 == field_w


def test_model_queue_error_fields(spec):
    block = model_block()
    fields = spec["registers"]["QERR_INFO"]["fields"]
    block.queue_fault(1, 3, 0xFFFF, 0x123456789ABCDEC0)
    expected = mask_of(*fields["CHANNEL"]) | mask_of(*fields["RESP"]) | mask_of(*fields["QERR_INFO"])
    assert block.register(bm.REG_QERR_INFO) == expected
    assert block.register(bm.REG_QERR_ADDR_LO) == 0x9ABCDEC0
    assert block.register(bm.REG_QERR_ADDR_HI) == 0x12345678
    status = spec["registers"]["STATUS"]["fields"]
    assert block.register(bm.REG_STATUS) == mask_of(*status["QUEUE_ERROR"])
    irq = spec["registers"]["IRQ_STATUS"]["fields"]
    assert block.register(bm.REG_IRQ_STATUS) == mask_of(*irq["QUEUE_ERROR"])


def field_mask(entry):
    mask = 0
    for lsb, width in entry["fields"].values():
        mask |= mask_of(lsb, width)
    return mask


def test_model_access_types(spec):
    """Writes of all ones to an idle model, register by register, read back as the access type
    and the fields allow."""
    for name, entry in spec["registers"].items():
        block = model_block()
        block.irq_status = field_mask(spec["registers"]["IRQ_STATUS"])
        block.queue_fault(1, 2, 5, 0x4000)
        block.perf_jobs = 9
        block.last_status = 0x101
        block.last_index = 3
        block.enable = 0
        before = {other["offset"]: block.register(other["offset"]) for other in spec["registers"].values()}
        offset = entry["offset"]
        if name == "RING_HEAD":
            block.apb_write(bm.REG_RING_SIZE, WORD_MASK)
            before = {other["offset"]: block.register(other["offset"]) for other in spec["registers"].values()}
        block.apb_write(offset, WORD_MASK)
        after = block.register(offset)
        access = entry["access"]
        if access == "RO":
            assert after == before[offset], name
        elif access == "WO":
            assert after == 0, name
        elif access == "W1C":
            assert after == 0 and before[offset] != 0, name
        elif name == "CTRL":
            # ABORT wins over ENABLE in one write
            assert after == 0, name
            block.apb_write(offset, mask_of(*entry["fields"]["ENABLE"]))
            assert block.register(offset) == mask_of(*entry["fields"]["ENABLE"])
        elif name == "RING_HEAD":
            # all ones is not below RING_SIZE, so only the second write is taken
            assert after == before[offset], name
            block.apb_write(offset, field_mask(entry) - 1)
            assert block.register(offset) == field_mask(entry) - 1, name
        else:
            assert after == field_mask(entry), name
        # side effects the specification gives: a RING_SIZE write moves the indices, an enable
        # clears STATUS.QUEUE_ERROR and a clear zeroes the counters
        for other_name, other in spec["registers"].items():
            if other_name.startswith("PERF_") and name == "PERF_CTRL":
                continue
            if other["offset"] not in (offset, bm.REG_RING_HEAD, bm.REG_RING_TAIL, bm.REG_CTRL,
                                       bm.REG_RING_SIZE, bm.REG_STATUS):
                assert block.register(other["offset"]) == before[other["offset"]], "%s after a write to %s" % (
                    other["offset"], name)


# testbench constants

# testbench constant to register
TB_OFFSETS = {
    "REG_CTRL": "CTRL",
    "REG_STATUS": "STATUS",
    "REG_RING_BASE_LO": "RING_BASE_LO",
    "REG_RING_SIZE": "RING_SIZE",
    "REG_QERR_INFO": "QERR_INFO",
    "PERF_CTRL": "PERF_CTRL",
    "PERF_STALL_AR_LO": "PERF_STALL_AR_LO",
    "PERF_LANE_OPS_LO": "PERF_LANE_OPS_LO",
}


def tb_value(constants, name):
    assert name in constants, "no testbench constant %s" % name
    values = set(constants[name].values())
    assert len(values) == 1, "%s differs between files: %s" % (name, constants[name])
    return values.pop()


def test_testbench_constants(spec):
    constants = load_tb_constants()
    registers = spec["registers"]
    for constant, register in TB_OFFSETS.items():
        assert tb_value(constants, constant) == registers[register]["offset"], constant
    listed = {name for name in constants if name.startswith("REG_") or name.startswith("PERF_")}
    assert listed - {"PERF_STALL_STRIDE"} == set(TB_OFFSETS), "testbench offsets not checked here"

    stride = tb_value(constants, "PERF_STALL_STRIDE")
    for channel in ("AR", "R", "AW", "W", "B"):
        index = tb_value(constants, "STALL_" + channel)
        offset = registers["PERF_STALL_AR_LO"]["offset"] + stride * index
        assert registers["PERF_STALL_%s_LO" % channel]["offset"] == offset, channel
    assert tb_value(constants, "STALL_CHANNELS") == 5

    fields = registers["CTRL"]["fields"]
    assert tb_value(constants, "CTRL_ENABLE") == fields["ENABLE"][0]
    assert tb_value(constants, "CTRL_ABORT") == fields["ABORT"][0]
    lsb, width = registers["STATUS"]["fields"]["JOBS"]
    assert (tb_value(constants, "STATUS_JOBS_LSB"), tb_value(constants, "STATUS_JOBS_W")) == (lsb, width)

    ctrl = spec["descriptor_ctrl"]
    assert tb_value(constants, "OPCODE_LSB") == ctrl["OPCODE"][0]
    assert tb_value(constants, "OPCODES") == 1 << ctrl["OPCODE"][1]
    assert tb_value(constants, "COSET_BIT") == ctrl["COSET"][0]
    assert tb_value(constants, "LAYOUT_BIT") == ctrl["LAYOUT"][0]
    assert (tb_value(constants, "LOG_N_LSB"), tb_value(constants, "LOG_N_W")) == ctrl["LOG_N"]
    assert tb_value(constants, "OP_POINTWISE") == spec["opcodes"]["pointwise"]

    status = spec["status_fields"]
    assert tb_value(constants, "CODE_W") == status["CODE"][1] and status["CODE"][0] == 0
    assert tb_value(constants, "CHANNEL_BIT") == status["CHANNEL"][0]
    assert tb_value(constants, "RESP_LSB") == status["RESP"][0]
    assert tb_value(constants, "STATUS_WORD_LSB") == 8 * spec["descriptor"]["STATUS"][0]
    assert tb_value(constants, "CODE_DONE") == spec["codes"]["DONE"]
    assert tb_value(constants, "CODE_AXI_ERROR") == spec["codes"]["AXI_ERROR"]
    assert tb_value(constants, "CODES") == max(spec["codes"].values()) + 1

    assert tb_value(constants, "AXI_RESP_SLVERR") == spec["resp"]["SLVERR"]
    assert tb_value(constants, "AXI_RESP_DECERR") == spec["resp"]["DECERR"]
    assert tb_value(constants, "DESC_SHIFT") == bm.DESC_BYTES.bit_length() - 1
    status_bytes = range(spec["descriptor"]["STATUS"][0], spec["descriptor"]["ERR_ADDR"][0] + spec["descriptor"]["ERR_ADDR"][1])
    assert tb_value(constants, "STRB_STATUS") == sum(1 << byte for byte in status_bytes)
