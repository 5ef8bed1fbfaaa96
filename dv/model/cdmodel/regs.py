"""Register map of the CD compensator, as the interface lists it."""

import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "nc_cd_regs.h"

ID_VALUE = 0x4E434344
VERSION_VALUE = 0x00010000

ID = 0x000
VERSION = 0x004
CTRL = 0x008
COMMIT = 0x010
STATUS = 0x020
ERRORS = 0x024
BEAT_COUNT = 0x030
COMMIT_COUNT = 0x040
REFUSE_COUNT = 0x044
SAT_COUNT_BASE = 0x050
COEF_BASE = 0x800

POLS = ("X", "Y")
PLACES = ("FWD", "MUL", "INV", "OUT")

CTRL_CLEAR = 1 << 0
COMMIT_GO = 1 << 0
STATUS_ACTIVE_BANK = 1 << 0
STATUS_HOLDING = 1 << 1
STATUS_EPOCH_SHIFT = 8
STATUS_EPOCH_MASK = 0xFF << STATUS_EPOCH_SHIFT

ERR_REFUSED = 1 << 0
ERR_SAT_SHIFT = 4
ERRORS_MASK = ERR_REFUSED | (0xFF << ERR_SAT_SHIFT)

COEF_I_MASK = 0x000003FF
COEF_Q_SHIFT = 16
COEF_MASK = 0x03FF03FF
COEF_W = 10


def sat_count(pol, place):
    return SAT_COUNT_BASE + 16 * pol + 4 * place


def err_sat(pol, place):
    return 1 << (ERR_SAT_SHIFT + 4 * pol + place)


def coef_offset(k):
    return COEF_BASE + 4 * k


def counter_name(pol, place):
    return f"sat_{PLACES[place].lower()}_{POLS[pol].lower()}"


COUNTERS = {BEAT_COUNT: "beat", COMMIT_COUNT: "commit", REFUSE_COUNT: "refuse"}
COUNTERS.update({sat_count(pol, place): counter_name(pol, place)
                 for pol in range(len(POLS)) for place in range(len(PLACES))})

RO_REGS = (ID, VERSION, STATUS) + tuple(COUNTERS)
WO_REGS = (CTRL, COMMIT)

NAMES = {ID: "ID", VERSION: "VERSION", CTRL: "CTRL", COMMIT: "COMMIT", STATUS: "STATUS",
         ERRORS: "ERRORS", BEAT_COUNT: "BEAT_COUNT", COMMIT_COUNT: "COMMIT_COUNT",
         REFUSE_COUNT: "REFUSE_COUNT"}
NAMES.update({sat_count(pol, place): f"SAT_COUNT_{PLACES[place]}_{POLS[pol]}"
              for pol in range(len(POLS)) for place in range(len(PLACES))})


def coef_count(lanes):
    return 4 * lanes


def is_mapped(addr, lanes=128):
    if addr & 3 or addr < 0 or addr >= 0x1000:
        return False
    if addr in NAMES:
        return True
    return COEF_BASE <= addr < coef_offset(coef_count(lanes))


def is_read_only(addr):
    return addr in RO_REGS


def is_write_only(addr):
    return addr in WO_REGS


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def pack_coef(i, q):
    """COEF word of one coefficient, I in bits 9:0 and Q in bits 25:16."""
    return (int(i) & COEF_I_MASK) | (int(q) & COEF_I_MASK) << COEF_Q_SHIFT


def unpack_coef(word):
    return signed(word, COEF_W), signed(int(word) >> COEF_Q_SHIFT, COEF_W)


def reset_value(addr):
    if addr == ID:
        return ID_VALUE
    if addr == VERSION:
        return VERSION_VALUE
    if addr >= COEF_BASE:
        k = (addr - COEF_BASE) // 4
        return pack_coef(*((256, 0), (0, -256), (-256, 0), (0, 256))[k % 4])
    return 0


# C header

_DEFINE = re.compile(r"^\s*#\s*define\s+([A-Za-z_]\w*)\s+(.+?)\s*$")
_SUFFIX = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")
_CAST = re.compile(r"\(\s*(?:unsigned|signed|int|uint32_t|int32_t|unsigned\s+int)\s*\)")


def read_header(path=None):
    """Object-like macros of the C header with an integer value, or None without a header.

    Function-like macros are left out. A macro may refer to macros defined
    before it.
    """
    path = Path(path) if path else HEADER
    if not path.exists():
        return None
    text = re.sub(r"/\*.*?\*/", " ", path.read_text(), flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    text = text.replace("\\\n", " ")
    values = {}
    for line in text.splitlines():
        match = _DEFINE.match(line)
        if not match:
            continue
        name, body = match.groups()
        if line.split(name, 1)[1].startswith("("):
            continue
        expr = _SUFFIX.sub(r"\1", _CAST.sub("", body))
        expr = re.sub(r"\b[A-Za-z_]\w*\b",
                      lambda m: str(values[m.group(0)]) if m.group(0) in values else m.group(0),
                      expr)
        if not re.fullmatch(r"[0-9a-fA-FxX\s()+\-*/<>|&~^]*", expr):
            continue
        try:
            values[name] = int(eval(expr.replace("/", "//"), {"__builtins__": {}}, {}))
        except (SyntaxError, ValueError, TypeError, ZeroDivisionError):
            continue
    return values
