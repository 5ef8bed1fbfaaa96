import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "nc_regs.h"

_DEFINE = re.compile(r"^\s*#\s*define\s+([A-Za-z_]\w*)(\(([^)]*)\))?\s+(.*?)\s*$")
_CAST = re.compile(r"\(\s*(unsigned|signed|int|uint32_t|int32_t|unsigned\s+int)\s*\)")
_SUFFIX = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")
_NAME = re.compile(r"[A-Za-z_]\w*")


class RegisterMap:
    """Register offsets and fields as software sees them in the C header."""

    def __init__(self, path=HEADER):
        self.path = Path(path)
        self.macros = {}
        self.values = {}
        text = self.path.read_text()
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
        text = re.sub(r"//[^\n]*", " ", text)
        for line in text.splitlines():
            match = _DEFINE.match(line)
            if not match or not match.group(4):
                continue
            params = None
            if match.group(2) is not None:
                params = [p.strip() for p in match.group(3).split(",") if p.strip()]
            self.macros[match.group(1)] = (params, match.group(4))

    def value(self, name, *args):
        key = (name, *(int(arg) for arg in args))
        if key not in self.values:
            self.values[key] = self._expand(name, *args)
        return self.values[key]

    def _expand(self, name, *args):
        if name not in self.macros:
            raise KeyError(f"{self.path.name} has no macro {name}")
        params, body = self.macros[name]
        if params is not None:
            if len(params) != len(args):
                raise TypeError(f"{name} takes {len(params)} arguments")
            for param, arg in zip(params, args):
                body = re.sub(rf"\b{param}\b", f"({int(arg)})", body)
        elif args:
            raise TypeError(f"{name} takes no arguments")
        return self._evaluate(body)

    def _evaluate(self, expr):
        expr = _CAST.sub("", expr)
        expr = _SUFFIX.sub(r"\1", expr)

        def expand(match):
            name = match.group(0)
            if name.startswith("0x") or name.startswith("0X"):
                return name
            return f"({self.value(name)})"

        expr = re.sub(r"(?<![0-9xX])\b[A-Za-z_]\w*\b", expand, expr)
        if not re.fullmatch(r"[0-9a-fA-FxX\s()+\-*/%<>&|^~]*", expr):
            raise ValueError(f"cannot evaluate {expr!r}")
        expr = expr.replace("/", "//")
        return int(eval(expr, {"__builtins__": {}}, {})) & 0xFFFFFFFF

    def offset(self, register, index=None):
        name = f"NC_{register}_OFFSET"
        if index is None:
            return self.value(name)
        return self.value(name, index)

    def field(self, register, field):
        shift = self.value(f"NC_{register}_{field}_SHIFT")
        mask = self.value(f"NC_{register}_{field}_MASK")
        if mask == 0 or (mask >> shift) & 1 == 0:
            raise ValueError(f"{register}.{field}: mask {mask:#x} does not start at bit {shift}")
        return shift, mask

    def pack(self, register, **fields):
        word = 0
        for name, value in fields.items():
            shift, mask = self.field(register, name.upper())
            width_mask = mask >> shift
            word |= (int(value) & width_mask) << shift
        return word

    def unpack(self, register, word, field):
        shift, mask = self.field(register, field.upper())
        return (word & mask) >> shift
