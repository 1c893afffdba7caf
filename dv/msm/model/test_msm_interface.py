import os
import re

import pytest

import msm_model as mm

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
SPEC = os.path.join(ROOT, "doc", "msm_interface.rst")
HEADER = os.path.join(ROOT, "sw", "bnt_msm_regs.h")


class ParseError(Exception):
    pass


def read_sections(path):
    """Section title -> text, for the titles underlined with dashes."""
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
    return {title: "\n".join(body) for title, body in sections.items()}


def list_tables(text):
    """Rows of every list-table in the text, each row a list of cell texts."""
    tables = []
    rows = None
    for line in text.splitlines():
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


def table(section, first_cell):
    for rows in list_tables(SECTIONS[section]):
        if rows and rows[0][0] == first_cell:
            return [[cell.replace("``", "") for cell in row] for row in rows[1:]]
    raise ParseError("no table headed %s in %s" % (first_cell, section))


def fields(text):
    """'[7:0] NAME, [8] OTHER' as {NAME: (lsb, width)}."""
    found = {}
    for high, low, name in re.findall(r"\[(\d+)(?::(\d+))?\] ([A-Z_]+)", text):
        low = int(low) if low else int(high)
        found[name] = (low, int(high) - low + 1)
    return found


def header_defines():
    with open(HEADER) as handle:
        text = handle.read()
    defines = re.findall(r"#define (BNT_MSM_\w+)\s+(0x[0-9A-Fa-f]+|[0-9]+)u\s*$", text, re.MULTILINE)
    return {name: int(value, 0) for name, value in defines}


SECTIONS = read_sections(SPEC)
REGISTERS = table("Registers", "Offset")


def test_spec_parsed():
    assert len(REGISTERS) >= 40
    for row in REGISTERS:
        assert len(row) == 5, row


@pytest.mark.parametrize("row", REGISTERS, ids=lambda row: row[1])
def test_register_offsets(row):
    offset, name = int(row[0], 16), row[1]
    assert getattr(mm, "REG_" + name) == offset
    assert header_defines()["BNT_MSM_" + name] == offset


def test_every_model_register_is_specified():
    specified = {row[1] for row in REGISTERS}
    model = {name[4:] for name in dir(mm) if name.startswith("REG_")}
    assert model == specified


def test_build_registers():
    rows = {row[1]: row for row in REGISTERS}
    assert int(rows["ID"][3], 16) == mm.ID_VALUE == header_defines()["BNT_MSM_ID_VALUE"]
    build = mm.Build.narrow(0x3B, 5, 3, 2)
    values = {"WINDOW_BITS": 5, "WINDOWS_PER_PASS": 3, "REDUCE_SEGMENTS": 2, "W": build.W,
              "FIELD_W": 64, "CURVE_B": mm.TEST_CURVE["b"], "B": 6}

    def compose(register):
        assert rows[register][3] == "build"
        total = 0
        for name, (low, width) in fields(rows[register][4]).items():
            assert values[name] < 1 << width
            total |= values[name] << low
        return total

    assert compose("CAPS") == build.caps()
    assert compose("FIELD") == build.field_register()
    assert compose("SCALAR") == build.scalar_register()


def test_control_and_interrupt_bits():
    rows = {row[1]: row for row in REGISTERS}
    assert fields(rows["CTRL"][4]) == {"ENABLE": (0, 1), "ABORT": (1, 1)}
    assert (mm.CTRL_ENABLE, mm.CTRL_ABORT) == (1, 2)
    assert fields(rows["STATUS"][4]) == {"BUSY": (0, 1), "QUEUE_ERROR": (1, 1)}
    assert (mm.STATUS_BUSY, mm.STATUS_QUEUE_ERROR) == (1, 2)
    irq = fields(rows["IRQ_STATUS"][4])
    assert irq == {"JOB_DONE": (0, 1), "JOB_ERROR": (1, 1), "QUEUE_ERROR": (2, 1)}
    assert (mm.IRQ_JOB_DONE, mm.IRQ_JOB_ERROR, mm.IRQ_QUEUE_ERROR) == (1, 2, 4)


def test_outcome_codes():
    rows = table("Job outcomes", "CODE")
    codes = {row[1]: int(row[0]) for row in rows}
    assert codes == {"DONE": 1, "NON_CANONICAL": 3, "AXI_ERROR": 4, "ABORTED": 5, "BAD_DESC": 6}
    defines = header_defines()
    for name, code in codes.items():
        assert getattr(mm, name) == code
        assert defines["BNT_MSM_JOB_" + name] == code


def test_status_word_fields():
    rows = table("Job outcomes", "Bits")
    layout = {row[1]: row[0] for row in rows}
    assert layout == {"CODE": "3:0", "CHANNEL": "4", "RESP": "6:5", "reserved": "31:7"}
    assert mm.status_word(0xF, 0, 0) == 0xF
    assert mm.status_word(0, 1, 0) == 1 << 4
    assert mm.status_word(0, 0, 3) == 3 << 5


def byte_range(text):
    match = re.fullmatch(r"(\d+) to (\d+)", text)
    if not match:
        raise ParseError("not a byte range: %r" % text)
    return int(match.group(1)), int(match.group(2)) + 1


def test_descriptor_layout():
    rows = table("Descriptor format", "Bytes")
    spans = {row[1]: byte_range(row[0]) for row in rows}
    assert spans["reserved"] == (48, 64)
    values = {"CTRL": mm.ctrl_word(mm.OPCODE_MSM, 1, 0x5A5A5), "STATUS": 0x11223344, "ERR_ADDR": 0x0102030405060708,
              "ERR_INDEX": 0xC0000007, "N": 0x3FFFFFF, "POINTS": 0x1122334455667780,
              "SCALARS": 0x99AABBCCDDEEFF40, "RESULT": 0x7766554433221100}
    data = mm.descriptor_bytes(values["N"], values["POINTS"], values["SCALARS"], values["RESULT"], irq=1,
                               ctrl_reserved=0x5A5A5, status=values["STATUS"], err_addr=values["ERR_ADDR"],
                               err_index=values["ERR_INDEX"], reserved=bytes(range(1, 17)))
    assert len(data) == spans["reserved"][1] == mm.DESC_BYTES
    for name, value in values.items():
        start, end = spans[name]
        assert int.from_bytes(data[start:end], "little") == value, name
    assert data[48:64] == bytes(range(1, 17))

    ctrl = fields(dict((row[1], row[2]) for row in rows)["CTRL"])
    assert ctrl == {"OPCODE": (0, 8), "IRQ": (8, 1)}
    err_index = fields(dict((row[1], row[2]) for row in rows)["ERR_INDEX"])
    assert err_index == {"INDEX": (0, 26), "SCALAR": (30, 1), "POINT": (31, 1)}
    assert (mm.ERR_INDEX_SCALAR, mm.ERR_INDEX_POINT, mm.MAX_POINTS) == (1 << 30, 1 << 31, 1 << 26)
    assert data[4:20] == mm.status_bytes(values["STATUS"], values["ERR_ADDR"], values["ERR_INDEX"])


def test_memory_format_sizes():
    rows = {row[0]: row for row in table("Memory formats", "Item")}
    assert rows["point i"][1].startswith("%d bytes at POINTS + %d i" % (mm.POINT_BYTES, mm.POINT_BYTES))
    assert rows["scalar i"][1].startswith("%d bytes at SCALARS + %d i" % (mm.SCALAR_BYTES, mm.SCALAR_BYTES))
    assert rows["result"][1].startswith("%d bytes" % mm.RESULT_BYTES)
    assert "infinity flag in bit %d" % mm.INFINITY_BIT in rows["point i"][2]
    defines = header_defines()
    assert defines["BNT_MSM_POINT_INF_BIT"] == mm.INFINITY_BIT


def test_parameters_and_constants():
    text = SECTIONS["Parameters"]
    defaults = {row[0]: row[2] for row in table("Parameters", "Parameter")}
    for name in ("FIELD_W", "CURVE_B", "WINDOW_BITS", "WINDOWS_PER_PASS", "REDUCE_SEGMENTS"):
        assert int(defaults[name]) == mm.DEFAULT_PARAMETERS[name.lower()], name
    q = int(re.search(r"q = ``(0x[0-9a-f]+)``", text).group(1), 16)
    r = int(re.search(r"r = ``(0x[0-9a-f]+)``", text).group(1), 16)
    q_t = int(re.search(r"q_t = ``(0x[0-9a-f]+)``", text).group(1), 16)
    b_t = int(re.search(r"q_t = ``0x[0-9a-f]+`` and ``CURVE_B`` (\d+)", text).group(1))
    assert (q, r) == (mm.BLS12_381["q"], mm.BLS12_381["r"])
    assert (q, r) == (mm.DEFAULT_PARAMETERS["modulus"], mm.DEFAULT_PARAMETERS["scalar_modulus"])
    assert (q_t, b_t) == (mm.TEST_CURVE["q"], mm.TEST_CURVE["b"])

    build = mm.Build.default()
    assert int(re.search(r"\((\d+) for r\)", text).group(1)) == build.B
    derived = [int(value) for value in re.findall(r"\((\d+) at the defaults\)", text)]
    assert derived == [build.W, build.M, build.passes]
