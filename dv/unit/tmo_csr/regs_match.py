import pathlib
import re
import subprocess
import sys

LITERAL = re.compile(r"^(?:(\d+)?'([hdbo]))?([0-9A-Fa-f_]+)$")
BASES = {"h": 16, "d": 10, "b": 2, "o": 8, None: 10}

# Macros of the header beyond the include, with the value each must have.
EXTRA = {
    "TMO_COEF_RE(1, 46)": 0x770,
    "TMO_COEF_IM(0, 0)": 0x404,
    "TMO_COEF_IM(1, 34)": 0x714,
    "TMO_COEF_ALIGNED_INDEX(4, 6)": 34,
    "TMO_COEF_CROSS_INDEX(1, 0)": 35,
    "TMO_COEF_CROSS_INDEX(3, 3)": 46,
    "TMO_COEF_TO_WORD(-1)": 0x3FFFF,
    "TMO_SHIFT_MASK(1)": 0x00000F,
    "TMO_SHIFT_MASK(6)": 0xF00000,
    "TMO_STATUS_MASK": 0x1FFF,
    "TMO_ST_MASK(TMO_ST_CAP_ERROR)": 0x1000,
    "TMO_SWS_REJ_MASK": 0x1C00,
    "TMO_SWS_ENG_MASK": 0xE000,
    "TMO_FEAT_NCOEF_MASK": 0xFF00,
    "TMO_CTRL_BYPASS_MASK": 0x2,
}


def include_values(path):
    values = {}
    for line in path.read_text().splitlines():
        match = re.match(r"\s*localparam\s+(?:integer|\[[^\]]*\])\s+(\w+)\s*=\s*([^;]+);", line)
        if not match:
            continue
        name, text = match.group(1), match.group(2).strip()
        literal = LITERAL.match(text)
        if not literal:
            raise SystemExit(f"cannot read the value of {name}: {text}")
        values[name] = int(literal.group(3).replace("_", ""), BASES[literal.group(2)])
    return values


# Every localparam of the include must be a macro of the header with the same
# value, and the header must compile without warnings as C99 and as C++17.
def main():
    include, header, out = (pathlib.Path(arg) for arg in sys.argv[1:4])
    out.mkdir(parents=True, exist_ok=True)
    expected = include_values(include)
    expected.update(EXTRA)
    lines = ['#include <stdio.h>', f'#include "{header.resolve()}"', "int main(void) {"]
    for name in expected:
        lines.append(f'  printf("%s %llu\\n", "{name}", (unsigned long long)({name}));')
    lines += ["  return 0;", "}"]
    source = out / "regs_match.c"
    source.write_text("\n".join(lines) + "\n")

    passed = failed = 0
    builds = [
        ["gcc", "-std=c99", "-x", "c"],
        ["g++", "-std=c++17", "-x", "c++"],
    ]
    for number, build in enumerate(builds):
        program = out / f"regs_match_{number}"
        command = build + ["-Wall", "-Wextra", "-Wpedantic", "-Werror", str(source), "-o", str(program)]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            print(f"FAIL: {' '.join(build[:2])} build\n{result.stderr}")
            failed += 1
            continue
        passed += 1
        seen = {}
        for row in subprocess.run([str(program)], capture_output=True, text=True, check=True).stdout.splitlines():
            name, value = row.rsplit(" ", 1)
            seen[name] = int(value)
        for name, value in expected.items():
            if seen.get(name) == value:
                passed += 1
            else:
                failed += 1
                print(f"FAIL: {name} is {seen.get(name)} in the header, {value} expected ({build[1]})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
