import re
from pathlib import Path

HEADER = Path(__file__).resolve().parents[2] / "sw" / "include" / "rjec_regs.h"

_DEFINE = re.compile(r"^\s*#define\s+RJEC_(\w+)(\(([^)]*)\))?\s+(.+?)\s*(/\*.*)?$")
_LITERAL = re.compile(r"\b(0[xX][0-9A-Fa-f]+|\d+)[uU][lL]*\b")


class Registers:
    """Every RJEC_ macro of the header as an attribute without its prefix.

    Object-like macros become integers and function-like ones become callables,
    so RJEC_COUNTER(k) is regs.COUNTER(k).
    """

    def __init__(self, path=HEADER):
        self._source = {}
        for line in Path(path).read_text().splitlines():
            match = _DEFINE.match(line)
            if not match or match.group(1) == "REGS_H":
                continue
            name, args, body = match.group(1, 3, 4)
            body = _LITERAL.sub(r"\1", body)
            body = re.sub(r"\bRJEC_(\w+)", r"_\1", body)
            params = [a.strip() for a in args.split(",")] if args is not None else None
            self._source[name] = (params, body)
        for name in self._source:
            setattr(self, name, self._build(name))

    def _build(self, name):
        params, body = self._source[name]
        scope = {"_" + other: getattr(self, other) for other in self._source if hasattr(self, other)}
        if params is None:
            return int(eval(body, {"__builtins__": {}}, scope))
        code = f"lambda {', '.join(params)}: int({body})"
        namespace = {"__builtins__": {"int": int}}
        namespace.update(scope)
        return eval(code, namespace)


REGS = Registers()
