#!/usr/bin/env python3
"""Check that the C register header defines every localparam of the register, counter and
drop reason include files with the same value, and the table sizes of the layout build."""

import argparse
import ast
import operator
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
REQUIRED_VH = ["icn_reg_map.vh", "icn_mib_map.vh", "icn_drop_reasons.vh", "icn_sched_defs.vh",
               "icn_ts_map.vh", "icn_frer_map.vh", "icn_qci_map.vh"]
OPTIONAL_VH = ["icn_params.vh"]
HEADER = "sw/icn_switch_regs.h"
LAYOUT_PARAMS = "syn/layout_params"
PORT_PARAMS = ("NUM_SPUR", "NUM_TRUNK")

# Names in these families must come from the include files, unless they name a field or a base.
CHECKED_PREFIXES = ("ICN_REG_", "ICN_RGN_", "ICN_MIB_", "ICN_RSN_", "ICN_IRQ_", "ICN_FDB_OP_",
                    "ICN_LAYOUT_")
FIELD_SUFFIXES = ("_MASK", "_SHIFT", "_BASE", "_STRIDE")

LOCALPARAM = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
DEFINE = re.compile(r"^\s*#\s*define\s+(\w+)(?:\s+(.*))?$")
SIZED = re.compile(r"(\d*)\s*'\s*([sS]?)([hHdDbBoO])\s*([0-9a-fA-F_xXzZ]+)")
C_LITERAL = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\b")

OPS = {
    ast.Add: operator.add,
    ast.Sub: operator.sub,
    ast.Mult: operator.mul,
    ast.LShift: operator.lshift,
    ast.RShift: operator.rshift,
    ast.BitOr: operator.or_,
    ast.BitAnd: operator.and_,
    ast.BitXor: operator.xor,
    ast.FloorDiv: operator.floordiv,
}


def evaluate(text, names):
    """Evaluate an integer constant expression over known names."""

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name):
            if node.id not in names:
                raise ValueError(f"unknown name {node.id}")
            return names[node.id]
        if isinstance(node, ast.BinOp) and type(node.op) in OPS:
            return OPS[type(node.op)](walk(node.left), walk(node.right))
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.USub):
            return -walk(node.operand)
        if isinstance(node, ast.UnaryOp) and isinstance(node.op, ast.Invert):
            return ~walk(node.operand)
        raise ValueError(f"unsupported expression {text!r}")

    return walk(ast.parse(text.strip(), mode="eval"))


def verilog_value(text, names):
    def sized(match):
        digits = match.group(4).replace("_", "")
        if re.search(r"[xXzZ]", digits):
            raise ValueError(f"unknown bits in {match.group(0)}")
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(3).lower()]
        value = int(digits, base)
        if match.group(1) and value >= (1 << int(match.group(1))):
            raise ValueError(f"{match.group(0)} does not fit its width")
        return str(value)

    return evaluate(SIZED.sub(sized, text).replace("/", "//"), names)


def parse_vh(path, names):
    params = {}
    text = re.sub(r"//[^\n]*", "", path.read_text())
    for name, expr in LOCALPARAM.findall(text):
        value = verilog_value(expr, names)
        names[name] = value
        params[name] = value
    return params


def parse_header(text):
    defines = {}
    values = {}
    problems = []
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    for line in text.splitlines():
        match = DEFINE.match(line)
        if not match:
            continue
        name, body = match.group(1), (match.group(2) or "").strip()
        if name in defines:
            problems.append(f"{name} is defined twice")
        defines[name] = body
        if not body:
            continue
        try:
            values[name] = evaluate(C_LITERAL.sub(lambda m: str(int(m.group(1), 0)), body), values)
        except (ValueError, SyntaxError) as error:
            problems.append(f"{name}: cannot evaluate {body!r} ({error})")
    return defines, values, problems


def compare(required, optional, header_text):
    defines, values, problems = parse_header(header_text)
    for name, value in sorted(required.items()):
        if name not in defines:
            problems.append(f"{name} is missing from the header")
        elif name in values and values[name] != value:
            problems.append(f"{name} is {values[name]:#x} in the header, {value:#x} in the RTL")
    for name, value in sorted(optional.items()):
        if name in values and values[name] != value:
            problems.append(f"{name} is {values[name]:#x} in the header, {value:#x} in the RTL")
    for name in sorted(defines):
        if (name.startswith(CHECKED_PREFIXES) and name not in required and name not in optional
                and not name.endswith(FIELD_SUFFIXES)):
            problems.append(f"{name} is not in the RTL include files and is not a field")
    return problems


def load(root):
    include = root / "rtl" / "include"
    names = {}
    optional = {}
    required = {}
    for file in OPTIONAL_VH:
        optional.update(parse_vh(include / file, names))
    for file in REQUIRED_VH:
        required.update(parse_vh(include / file, names))
    for name in required:
        optional.pop(name, None)
    required.update(parse_layout(root / LAYOUT_PARAMS))
    return required, optional, (root / HEADER).read_text()


def parse_layout(path):
    """Table sizes of the layout build, as ICN_LAYOUT_ names."""
    sizes = {}
    for line in path.read_text().splitlines():
        words = line.split("#")[0].split()
        if len(words) == 2 and words[0] not in PORT_PARAMS:
            sizes[f"ICN_LAYOUT_{words[0]}"] = int(words[1], 0)
    return sizes


def self_test(required, optional, header_text):
    """Each planted fault must be reported, otherwise the check itself is broken."""
    name = "ICN_REG_TIME_SET_NS"
    faults = {
        "missing define": re.sub(rf"^#define {name}\b.*$", "", header_text, flags=re.M),
        "wrong value": re.sub(rf"^(#define ICN_RSN_PORT_DOWN\s+)\S+", r"\g<1>19u", header_text,
                              flags=re.M),
        "stray register": header_text.replace("#endif", "#define ICN_REG_TIME_SET_NSX 0x02Cu\n#endif"),
        "bad layout size": re.sub(r"^(#define ICN_LAYOUT_SID_ENTRIES\s+)\S+", r"\g<1>0x3u",
                                  header_text, flags=re.M),
        "bad params value": header_text.replace("#define ICN_HOST_PORT                 14u",
                                                "#define ICN_HOST_PORT                 13u"),
    }
    failed = []
    for label, text in faults.items():
        if text == header_text:
            failed.append(f"self-test fault '{label}' could not be planted")
        elif not compare(required, optional, text):
            failed.append(f"self-test fault '{label}' was not reported")
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=ROOT, help="repository root")
    args = parser.parse_args()
    try:
        required, optional, header_text = load(args.root)
    except (OSError, ValueError, SyntaxError) as error:
        print(f"check_reg_header: FAILED: {error}")
        return 1
    if not required:
        print("check_reg_header: FAILED: no localparams found")
        return 1
    problems = compare(required, optional, header_text)
    problems += self_test(required, optional, header_text)
    for problem in problems:
        print(f"check_reg_header: {problem}")
    if problems:
        print(f"check_reg_header: FAILED with {len(problems)} problems")
        return 1
    print(f"check_reg_header: PASSED, {len(required)} names match")
    return 0


if __name__ == "__main__":
    sys.exit(main())
