#!/usr/bin/env python3

import argparse
import itertools
import json
import re
import subprocess
import sys
from pathlib import Path

CFLAGS = ["-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic"]

# bench names that predate the header's naming, bench name to header name
LEGACY_NAMES = {
    "SCTRL_SATELLITE": "MGZ_S_CTRL_SOURCE_MASK",
    "DESC_ENTRY_BYTES": "MGZ_RING_ENTRY_BYTES",
    "HEADER": "MGZ_CODE_HDR",
    "TABLE": "MGZ_TABLE_WORD",
}
LEGACY_PATTERNS = [
    (re.compile(r"^REG_(\w+)$"), r"MGZ_\1"),
    (re.compile(r"^SC_(\w+)$"), r"MGZ_S_\1"),
    (re.compile(r"^ERRB_(\w+)$"), r"MGZ_ERR_\1_SHIFT"),
    (re.compile(r"^SCTRL_(\w+)$"), r"MGZ_S_CTRL_\1_MASK"),
]

# the AXI response codes in the package belong to the bus, not to the register map
NOT_REGISTER_MAP = re.compile(r"^RESP_")

# argument values at which every address macro and function is evaluated
ARGUMENT_VALUES = [0, 1, 2, 5, 31]

SV_LITERAL = re.compile(r"^(\d+)'(s?)([bdh])([0-9a-fA-F_]+)$")


class Result:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def fail(self, name, message):
        print(f"FAIL {name}: {message}")
        self.failed += 1


def header_name(bench_name):
    if bench_name in LEGACY_NAMES:
        return LEGACY_NAMES[bench_name]
    for pattern, template in LEGACY_PATTERNS:
        if pattern.match(bench_name):
            return pattern.sub(template, bench_name)
    return "MGZ_" + bench_name


# the header's own directives, as the preprocessor reads them
def header_defines(cc, header):
    output = subprocess.run(
        [cc, *CFLAGS, "-E", "-dD", "-x", "c", str(header)],
        check=True, capture_output=True, text=True).stdout
    defines = {}
    problems = []
    current = None
    for line in output.splitlines():
        marker = re.match(r'^# \d+ "(.*)"', line)
        if marker:
            current = marker.group(1)
            continue
        if current != str(header) or not line.strip():
            continue
        match = re.match(r"^#define (\w+)(\(([\w, ]*)\))?(?: (.*))?$", line)
        if not match:
            problems.append(line)
            continue
        name, params, body = match.group(1), match.group(3), match.group(4) or ""
        if name in defines:
            problems.append(line)
            continue
        defines[name] = {
            "params": None if match.group(2) is None else [p.strip() for p in params.split(",")],
            "body": body.strip(),
        }
    return defines, problems


def call_text(name, values):
    return f"{name}({', '.join(str(v) for v in values)})"


def argument_tuples(count):
    return list(itertools.product(ARGUMENT_VALUES, repeat=count))


# prints each define's value, its size and whether it keeps its value inside a
# larger expression, which a body or an argument without parentheses does not
def c_program(header, defines, guard):
    lines = [
        "#include <stdio.h>",
        f'#include "{header.name}"',
        f'#include "{header.name}"',
        "",
        "static void object(const char *name, unsigned long long value, unsigned long long size,",
        "                   unsigned long long wrapped, int safe) {",
        '  printf("object %s %llu %llu %llu %d\\n", name, value, size, wrapped, safe);',
        "}",
        "",
        "#define OBJECT(name) object(#name, (unsigned long long)(name), sizeof(name), \\",
        "    (unsigned long long)(0 * (name) - 1), ~name == ~(name) && 2u * name == 2u * (name))",
        "",
        "int main(void) {",
    ]
    for name, define in defines.items():
        if name == guard:
            continue
        if define["params"] is None:
            lines.append(f"  OBJECT({name});")
            continue
        for values in argument_tuples(len(define["params"])):
            plain = ", ".join(f"{v}u" for v in values)
            # an argument given as a sum finds a parameter used without parentheses
            summed = ", ".join(f"0u + {v}u" for v in values)
            shown = " ".join(str(v) for v in values)
            lines.append(
                f'  printf("call {name} {shown} %llu %llu %d\\n", '
                f"(unsigned long long)({name}({plain})), "
                f"(unsigned long long)sizeof({name}({plain})), "
                f"~{name}({summed}) == ~({name}({plain})));")
    lines += ["  return 0;", "}", ""]
    return "\n".join(lines)


def header_values(cc, header, defines, guard, build):
    source = build / "header_values.c"
    binary = build / "header_values"
    source.write_text(c_program(header, defines, guard))
    subprocess.run([cc, *CFLAGS, "-I", str(header.parent), "-o", str(binary), str(source)],
                   check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    objects = {}
    calls = {}
    problems = []
    for line in output.splitlines():
        fields = line.split()
        try:
            if fields[0] == "object" and len(fields) == 6:
                objects[fields[1]] = {
                    "value": int(fields[2]), "size": int(fields[3]),
                    "wrapped": int(fields[4]), "safe": fields[5] == "1"}
                continue
            if fields[0] == "call" and len(fields) >= 5:
                name = fields[1]
                arguments = tuple(int(f) for f in fields[2:-3])
                calls.setdefault(name, {})[arguments] = {
                    "value": int(fields[-3]), "size": int(fields[-2]), "safe": fields[-1] == "1"}
                continue
        except (IndexError, ValueError):
            pass
        problems.append(line)
    return objects, calls, problems


# a constant as slang prints it, None where it has unknown bits or is negative
def sv_value(text):
    match = SV_LITERAL.match(text or "")
    if not match:
        return None
    width, _, base, digits = match.groups()
    digits = digits.replace("_", "")
    if not re.fullmatch({"b": "[01]+", "d": "[0-9]+", "h": "[0-9a-fA-F]+"}[base], digits):
        return None
    value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
    return value if value < (1 << int(width)) else None


def slang_json(slang, files, top, build, name):
    out = build / name
    command = [slang, "--quiet", "--ast-json", str(out), *map(str, files)]
    command += ["--top", top] if top else ["-Wno-missing-top"]
    subprocess.run(command, check=True)
    return json.loads(out.read_text())


def find_members(node, kind, name):
    if isinstance(node, dict):
        if node.get("kind") == kind and node.get("name") == name:
            return node.get("members", [])
        children = node.values()
    elif isinstance(node, list):
        children = node
    else:
        return None
    for child in children:
        found = find_members(child, kind, name)
        if found is not None:
            return found
    return None


# the package's parameters and register functions, as slang elaborates them
def bench_definitions(slang, package, build):
    members = find_members(slang_json(slang, [package], None, build, "package.json"),
                           "Package", package.stem)
    if members is None:
        raise RuntimeError(f"slang found no package {package.stem} in {package}")
    parameters = {}
    functions = {}
    for member in members:
        if member.get("kind") == "Parameter" and not NOT_REGISTER_MAP.match(member["name"]):
            parameters[member["name"]] = member.get("value")
        elif member.get("kind") == "Subroutine" and member["name"].endswith("_reg"):
            functions[member["name"]] = [
                m["name"] for m in member.get("members", []) if m.get("kind") == "FormalArgument"]
    return parameters, functions


# each register function at every argument tuple, as a parameter of a small
# module, so that slang evaluates the call
def bench_calls(slang, package, functions, build):
    names = {}
    lines = ["module header_probe;"]
    for function, arguments in functions.items():
        for values in argument_tuples(len(arguments)):
            parameter = f"P{len(names)}"
            names[parameter] = (function, values)
            call = ", ".join(str(v) for v in values)
            lines.append(f"  localparam longint unsigned {parameter} = "
                         f"{package.stem}::{function}({call});")
    lines += ["endmodule", ""]
    probe = build / "header_probe.sv"
    probe.write_text("\n".join(lines))
    members = find_members(slang_json(slang, [package, probe], "header_probe", build, "probe.json"),
                           "InstanceBody", "header_probe")
    if members is None:
        raise RuntimeError("slang gave no body of the probe module")
    values = {}
    for member in members:
        if member.get("kind") == "Parameter" and member["name"] in names:
            function, arguments = names[member["name"]]
            values.setdefault(function, {})[arguments] = member.get("value")
    return values


# a mask in place must be one run of ones whose lowest bit is its shift
def shift_mask_consistent(objects, name):
    if not name.endswith("_MASK"):
        return True
    shift = name[:-len("_MASK")] + "_SHIFT"
    if shift not in objects:
        return True
    mask = objects[name]["value"]
    field = mask >> objects[shift]["value"]
    return mask != 0 and field & 1 == 1 and field & (field + 1) == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--header", type=Path, required=True)
    parser.add_argument("--package", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--cc", default="gcc")
    parser.add_argument("--slang", default="slang")
    args = parser.parse_args()
    args.build.mkdir(parents=True, exist_ok=True)
    result = Result()

    defines, problems = header_defines(args.cc, args.header)
    for line in problems:
        result.fail("header", f"line not understood or defined twice: {line}")
    guard = re.sub(r"\W", "_", args.header.name).upper()
    objects, calls, problems = header_values(args.cc, args.header, defines, guard, args.build)
    for line in problems:
        result.fail("header", f"unparsed output line: {line}")
    parameters, functions = bench_definitions(args.slang, args.package, args.build)
    bench_results = bench_calls(args.slang, args.package, functions, args.build)

    # every header define, with the bench definitions that map to it
    counterparts = {name: [] for name in defines}
    for bench in list(parameters) + list(functions):
        target = header_name(bench[:-len("_reg")].upper() if bench in functions else bench)
        if target in counterparts:
            counterparts[target].append(bench)
        else:
            result.fail(bench, f"bench definition with no header counterpart {target}")

    if guard in defines:
        if defines[guard]["params"] is None and not defines[guard]["body"]:
            result.passed += 1
        else:
            result.fail(guard, "include guard with a body or parameters")
    else:
        result.fail(guard, "include guard missing")

    for name, define in defines.items():
        if name == guard:
            continue
        errors = []
        if not counterparts[name]:
            errors.append("no bench definition")
        if define["params"] is None:
            seen = objects.get(name)
            if seen is None:
                errors.append("no value printed")
            else:
                if seen["size"] != 4 or seen["wrapped"] != 0xFFFFFFFF:
                    errors.append("not an unsigned int constant")
                if not seen["safe"]:
                    errors.append("body changes meaning inside an expression")
                if not shift_mask_consistent(objects, name):
                    errors.append("mask is not one run of ones starting at its shift")
        else:
            tuples = argument_tuples(len(define["params"]))
            seen_calls = calls.get(name, {})
            if set(seen_calls) != set(tuples):
                errors.append("not every call printed")
            for values, seen in seen_calls.items():
                if seen["size"] != 4:
                    errors.append(f"{call_text(name, values)} is not a 32-bit value")
                if not seen["safe"]:
                    errors.append(f"{call_text(name, values)} changes meaning inside an expression")
        for bench in counterparts[name]:
            if bench in parameters:
                expected = sv_value(parameters[bench])
                if expected is None:
                    errors.append(f"{bench} has no value slang could give ({parameters[bench]})")
                    continue
                if define["params"] is None:
                    seen = objects.get(name)
                    if seen is not None and seen["value"] != expected:
                        errors.append(f"0x{seen['value']:X}, {bench} is 0x{expected:X}")
                else:
                    # a bench base address stands for the macro with every index 0
                    zero = tuple(0 for _ in define["params"])
                    seen = calls.get(name, {}).get(zero)
                    if seen is None or seen["value"] != expected:
                        shown = "none" if seen is None else f"0x{seen['value']:X}"
                        errors.append(f"{call_text(name, zero)} is {shown}, {bench} is 0x{expected:X}")
                continue
            if define["params"] is None:
                errors.append(f"{bench} is a function, the header define takes no arguments")
                continue
            if len(functions[bench]) != len(define["params"]):
                errors.append(f"{bench} takes {len(functions[bench])} arguments, the header "
                              f"macro {len(define['params'])}")
                continue
            bench_values = bench_results.get(bench, {})
            for values in argument_tuples(len(define["params"])):
                expected = sv_value(bench_values.get(values))
                seen = calls.get(name, {}).get(values)
                if expected is None:
                    errors.append(f"{call_text(bench, values)} has no value from slang")
                elif seen is None or seen["value"] != expected:
                    shown = "none" if seen is None else f"0x{seen['value']:X}"
                    errors.append(f"{call_text(name, values)} is {shown}, "
                                  f"{call_text(bench, values)} is 0x{expected:X}")
        if errors:
            result.fail(name, "; ".join(errors[:4]) + ("; ..." if len(errors) > 4 else ""))
        else:
            result.passed += 1

    objects_count = sum(1 for d in defines.values() if d["params"] is None)
    print(f"header: {len(defines)} defines ({objects_count} values including the include guard, "
          f"{len(defines) - objects_count} address macros), bench package: {len(parameters)} "
          f"parameters and {len(functions)} register functions")
    print(f"test-header: {result.passed} passed, {result.failed} failed")
    return 0 if result.failed == 0 else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (subprocess.CalledProcessError, OSError, RuntimeError, json.JSONDecodeError) as error:
        if getattr(error, "stderr", None):
            print(error.stderr, end="")
        print(f"FAIL test-header: {error}")
        print("test-header: 0 passed, 1 failed")
        sys.exit(1)
