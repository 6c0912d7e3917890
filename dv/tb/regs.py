# ============================================================================
# regs.py : register offsets and fields from the C header
# ============================================================================

import ast
import operator
import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "include" / "pb_regs.h"

DEFINE = re.compile(r"^\s*#\s*define\s+([A-Za-z_]\w*)(\(([^)]*)\))?\s+(.*?)\s*$")
INTEGER_SUFFIX = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")
CAST = re.compile(r"\(\s*(unsigned|signed|int|long|u?int\d+_t|size_t|uintptr_t)(\s+(int|long))*\s*\)")

OPERATORS = {
    ast.Add: operator.add,
    ast.Sub: operator.sub,
    ast.Mult: operator.mul,
    ast.FloorDiv: operator.floordiv,
    ast.Div: operator.floordiv,
    ast.LShift: operator.lshift,
    ast.RShift: operator.rshift,
    ast.BitOr: operator.or_,
    ast.BitAnd: operator.and_,
    ast.BitXor: operator.xor,
    ast.Mod: operator.mod,
}


class HeaderError(Exception):
    pass


def _evaluate(node, names, functions=None):
    if isinstance(node, ast.Expression):
        return _evaluate(node.body, names, functions)
    if isinstance(node, ast.Constant) and isinstance(node.value, int):
        return node.value
    if isinstance(node, ast.BinOp) and type(node.op) in OPERATORS:
        left = _evaluate(node.left, names, functions)
        return OPERATORS[type(node.op)](left, _evaluate(node.right, names, functions))
    if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.Invert):
        return ~_evaluate(node.operand, names, functions)
    if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.USub):
        return -_evaluate(node.operand, names, functions)
    if isinstance(node, ast.Name) and node.id in names:
        return names[node.id]
    if isinstance(node, ast.Call) and functions and getattr(node.func, "id", None) in functions:
        return functions[node.func.id](*[_evaluate(item, names, functions) for item in node.args])
    raise HeaderError(f"cannot evaluate {ast.dump(node)}")


class RegisterHeader:
    """The integer #defines of the header, function-like ones included."""

    def __init__(self, path=None):
        self.path = Path(path or HEADER)
        if not self.path.is_file():
            raise HeaderError(f"register header {self.path} is missing")
        self.values = {}
        self.functions = {}
        self._parse(self.path.read_text())

    @staticmethod
    def _clean(text):
        text = re.sub(r"/\*.*?\*/", " ", text)
        text = re.sub(r"//.*", "", text)
        text = CAST.sub(" ", text)
        return INTEGER_SUFFIX.sub(r"\1", text).strip()

    def _parse(self, text):
        text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
        text = text.replace("\\\n", " ")
        raw = {}
        for line in text.splitlines():
            match = DEFINE.match(line)
            if not match:
                continue
            name, _, parameters, body = match.groups()
            body = self._clean(body)
            if parameters is not None:
                self.functions[name] = ([p.strip() for p in parameters.split(",") if p.strip()], body)
            elif body:
                raw[name] = body

        # Resolve in passes, because a define may use a later one
        for _ in range(len(raw) + 1):
            progress = False
            for name, body in list(raw.items()):
                try:
                    self.values[name] = self._expression(body, self.values)
                except (HeaderError, SyntaxError):
                    continue
                del raw[name]
                progress = True
            if not progress:
                break

    def _expression(self, body, names):
        body = body.replace("/", "//").replace("////", "//")
        functions = {name: (lambda *arguments, name=name: self.call(name, *arguments)) for name in self.functions}
        return _evaluate(ast.parse(body, mode="eval"), names, functions)

    def call(self, name, *arguments):
        parameters, body = self.functions[name]
        names = dict(self.values)
        names.update(zip(parameters, arguments))
        return self._expression(body, names)

    def find(self, candidates):
        for name in candidates:
            if name in self.values:
                return name, self.values[name]
        return None, None


# ============================================================================
# Register map seen by the tests
# ============================================================================
REGISTERS = (
    "ID",
    "CTRL",
    "STATUS",
    "ERROR",
    "STEP",
    "PHASE_CYCLES",
    "CNT_ACCEPTED",
    "CNT_LATE",
    "CNT_OUT_OF_WINDOW",
    "CNT_RETIRED",
    "CNT_SPIKES",
    "CNT_STEPS",
    "CNT_LIST_ERRORS",
)

FIELDS = {
    "CTRL": ("ENABLE", "RING_CLEAR", "COUNTER_CLEAR"),
    "STATUS": ("IDLE", "SWEEP_BUSY", "STEPPING", "PHASE", "PROFILE_PENDING"),
    "ERROR": ("LATE", "OUT_OF_WINDOW", "LIST_ERROR", "RING_CLEAR", "STEP_WRITE", "STEP_PROTOCOL"),
}

PREFIXES = ("PB_", "PB_REG_", "")
OFFSET_SUFFIXES = ("", "_OFFSET", "_OFS", "_OFF", "_ADDR", "_REG")
FIELD_SUFFIXES = ("", "_MASK", "_MSK", "_BIT", "_SHIFT", "_POS", "_LSB")


class RegisterMap:
    def __init__(self, header=None):
        self.header = header or RegisterHeader()
        self.offsets = {name: self._offset(name) for name in REGISTERS}
        self.fields = {
            (register, name): self._field(register, name) for register, names in FIELDS.items() for name in names
        }
        self.table_bases = {region: self._table_base(region) for region in ("AXON", "NEURON", "RING", "SYN")}
        self.profile_lo_offsets = [self._profile("LO", k) for k in range(16)]
        self.profile_hi_offsets = [self._profile("HI", k) for k in range(16)]

    def _offset(self, register):
        candidates = [f"{prefix}{register}{suffix}" for prefix in PREFIXES for suffix in OFFSET_SUFFIXES]
        name, value = self.header.find(candidates)
        if name is None:
            raise HeaderError(f"no offset for register {register} in {self.header.path.name}")
        return value

    def _field(self, register, field):
        stems = [f"{prefix}{register}_{field}" for prefix in PREFIXES]
        for stem in stems:
            for suffix in FIELD_SUFFIXES:
                name = stem + suffix
                if name not in self.header.values:
                    continue
                value = self.header.values[name]
                if suffix in ("_BIT", "_SHIFT", "_POS", "_LSB"):
                    return 1 << value
                return value
        raise HeaderError(f"no field {register}.{field} in {self.header.path.name}")

    def _table_base(self, region):
        name, value = self.header.find([f"PB_AXI_{region}_BASE", f"PB_{region}_BASE", f"PB_TABLE_{region}_BASE"])
        if name is None:
            raise HeaderError(f"no AXI4 base of the {region.lower()} region in {self.header.path.name}")
        return value

    def _profile(self, half, index):
        names = [f"{prefix}PROFILE_{half}" for prefix in PREFIXES]
        for name in names:
            if name in self.header.functions:
                return self.header.call(name, index)
        base, value = self.header.find(
            [f"{prefix}PROFILE_{half}_{kind}" for prefix in PREFIXES for kind in ("BASE", "OFFSET", "0")]
            + [f"{prefix}PROFILE_{half}{suffix}" for prefix in PREFIXES for suffix in OFFSET_SUFFIXES]
        )
        if base is None:
            raise HeaderError(f"no PROFILE_{half} offset in {self.header.path.name}")
        _, stride = self.header.find(
            [f"{prefix}PROFILE_{kind}" for prefix in PREFIXES for kind in ("STRIDE", "STEP", "SIZE")]
        )
        return value + (stride or 8) * index

    def offset(self, register):
        return self.offsets[register]

    def field(self, register, name):
        return self.fields[(register, name)]
