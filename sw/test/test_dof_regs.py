#!/usr/bin/env python3
"""Check the register header against the register map of the specification."""

import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "include" / "dof_regs.h"
FULL = 0xFFFFFFFF


class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, what):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL: {what}")


def read_tables(text):
    """Return (section title, rows) for every list-table, rows as lists of cell strings."""
    lines = text.splitlines()
    tables = []
    section = ""
    index = 0
    while index < len(lines):
        line = lines[index]
        if index + 1 < len(lines) and re.fullmatch(r"[=\-~]{3,}", lines[index + 1]) and line.strip():
            section = line.strip()
        if line.startswith(".. list-table::"):
            rows = []
            index += 1
            while index < len(lines) and (lines[index].startswith(" ") or not lines[index].strip()):
                row_line = lines[index]
                if row_line.startswith("   * - "):
                    rows.append([row_line[len("   * - "):].strip()])
                elif row_line.startswith("     - ") and rows:
                    rows[-1].append(row_line[len("     - "):].strip())
                elif row_line.startswith("       ") and rows:
                    rows[-1][-1] += " " + row_line.strip()
                index += 1
            tables.append((section, rows))
            continue
        index += 1
    return tables


def field_bits(text):
    """Union of the bit ranges that start the fields of a register description."""
    bits = 0
    for segment in text.split(";"):
        segment = segment.strip()
        if not re.match(r"\d", segment) and ": " in segment:
            segment = segment.rsplit(": ", 1)[1]
        match = re.match(r"(\d+)(?::(\d+))?(?=\s|$)", segment)
        if match:
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            bits |= ((1 << (high - low + 1)) - 1) << low
    if bits == 0:
        for match in re.finditer(r"\bbit (\d+)\b", text):
            bits |= 1 << int(match.group(1))
    return bits


def names_of(cell):
    names = re.findall(r"``(\w+)``", cell)
    full = []
    for name in names:
        if name.startswith("_") and full:
            full.append(full[0].rsplit("_", 1)[0] + name)
        else:
            full.append(name)
    return full


def read_spec(results):
    text = SPEC.read_text()
    tables = read_tables(text)
    registers = {}
    parameters = {}
    contexts = {}
    codes = {}
    flags = {}
    words = []
    for section, rows in tables:
        header = rows[0] if rows else []
        body = rows[1:]
        if header[:2] == ["Offset", "Name"]:
            columns = {name: position for position, name in enumerate(header)}
            for row in body:
                offsets = [int(value, 0) for value in re.findall(r"0x[0-9A-Fa-f]+", row[0])]
                names = names_of(row[columns["Name"]])
                reset = int(row[columns["Reset"]], 0)
                fields = row[columns["Fields"]]
                access = row[columns["Access"]] if "Access" in columns else "RW"
                for offset, name in zip(offsets, names):
                    entry = {"offset": offset, "reset": reset, "fields": fields, "access": access}
                    if section == "Parameter sets":
                        parameters[name] = entry
                    elif section == "Camera contexts":
                        entry["access"] = "RO"
                        contexts[name] = entry
                    else:
                        registers[name] = entry
        if header[:2] == ["Code", "Event"]:
            for row in body:
                codes[int(row[0])] = row[1]
        if header[:2] == ["Bit", "Name"] and section == "Flow record":
            for row in body:
                flags[names_of(row[1])[0]] = int(row[0])
        if header[:2] == ["Word", "Content"]:
            for row in body:
                numbers = [int(value) for value in re.findall(r"\d+", row[0])]
                if " to " in row[0]:
                    numbers = list(range(numbers[0], numbers[1] + 1))
                words.append((numbers, row[1]))
    bases = block_bases(results, text, "Set n", "parameter set")
    context_bases = block_bases(results, text, "Context c", "camera context")
    match = re.search(r"high word whose\s+bits (\d+):(\d+) hold", text)
    results.check(match is not None, "specification names the high address word bits")
    high_bits = (1 << (int(match.group(1)) - int(match.group(2)) + 1)) - 1 if match else None
    return registers, parameters, contexts, codes, flags, words, bases, context_bases, high_bits


def block_bases(results, text, subject, what):
    """Bases listed in the sentence "<subject> starts at ``...`` (0x..., 0x... and 0x...)"."""
    match = re.search(subject + r" starts at\s+``[^`]*``\s+\(([^)]*)\)", text)
    results.check(match is not None, f"specification names the {what} bases")
    if not match:
        return []
    return [int(value, 0) for value in re.findall(r"0x[0-9A-Fa-f]+", match.group(1))]


def read_header(results):
    """Compile a program that prints every object-like macro of the header."""
    names = []
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+(DOF_\w+)\s+\S", line)
        if match and not re.match(r"#define\s+DOF_\w+\(", line) and match.group(1) != "DOF_REGS_H":
            names.append(match.group(1))
    with tempfile.TemporaryDirectory() as directory:
        source = pathlib.Path(directory) / "dump.c"
        program = pathlib.Path(directory) / "dump"
        body = "".join(
            f'  printf("{name} %llu\\n", (unsigned long long)({name}));\n' for name in names
        )
        source.write_text(
            f'#include <stdio.h>\n#include "dof_regs.h"\nint main(void) {{\n{body}'
            "  for (unsigned set = 0; set < DOF_PSETS; set++)\n"
            "    printf(\"PSET%u %llu\\n\", set, (unsigned long long)DOF_REG_PSET(set, DOF_PSET_WTIMEOUT));\n"
            "  for (unsigned camera = 0; camera < DOF_CAMERAS; camera++)\n"
            "    printf(\"CTX%u %llu\\n\", camera,\n"
            "           (unsigned long long)DOF_REG_CTX(camera, DOF_CTX_SIZE_OFFSET));\n"
            "  printf(\"JOB_CTRL_PSET3 %llu\\n\", (unsigned long long)DOF_JOB_CTRL_PSET(3u));\n"
            "  return 0;\n}\n"
        )
        build = subprocess.run(
            ["cc", "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent), "-o", str(program),
             str(source)],
            capture_output=True,
            text=True,
        )
        results.check(build.returncode == 0, f"header compiles: {build.stderr.strip()}")
        if build.returncode != 0:
            return {}
        output = subprocess.run([str(program)], capture_output=True, text=True, check=True).stdout
    values = {}
    for line in output.splitlines():
        name, value = line.split()
        values[name] = int(value)
    return values


def masks_of(values, name):
    prefix = f"DOF_{name}_"
    return [value for key, value in values.items() if key.startswith(prefix) and key.endswith("_MASK")]


def check_register(results, values, name, entry, offset_macro, implemented):
    print(f"register {name}")
    results.check(values.get(offset_macro) == entry["offset"],
                  f"{offset_macro} = {values.get(offset_macro)}, specification {entry['offset']:#x}")
    reset_macro = f"DOF_{name}_RESET"
    if not name.endswith(("_LO", "_HI")):
        results.check(values.get(reset_macro) == entry["reset"],
                      f"{reset_macro} = {values.get(reset_macro)}, specification {entry['reset']:#x}")
    masks = masks_of(values, name)
    union = 0
    for mask in masks:
        results.check(union & mask == 0, f"{name}: overlapping field masks")
        union |= mask
    for key, mask in values.items():
        if key.startswith(f"DOF_{name}_") and key.endswith("_MASK"):
            shift_key = key[:-len("_MASK")] + "_SHIFT"
            if shift_key in values and mask:
                low = (mask & -mask).bit_length() - 1
                results.check(values[shift_key] == low, f"{shift_key} matches {key}")
    if implemented is None:
        results.check(not masks or union == FULL, f"{name}: whole-word register has partial masks")
    else:
        results.check(union == implemented,
                      f"{name}: header fields {union:#010x}, specification {implemented:#010x}")
    if entry["reset"] and implemented is not None:
        results.check(entry["reset"] & ~implemented == 0, f"{name}: reset value outside its fields")


# Header field of each register that the specification describes field by field, and the words
# that open its description
FIELD_PHRASES = {
    "LAST_STATUS": {"DONE": "done", "READ_ERR": "read error", "WRITE_ERR": "write error",
                    "WTIMEOUT": "write timeout", "ABORTED": "aborted",
                    "ILLEGAL": "illegal parameters", "NO_PRIOR": "no prior", "TAG": "tag"},
    "JOB_CTRL": {"TAG": "tag", "PSET_LO": "parameter set, bit 0", "PRIOR_EN": "prior enable",
                 "MASK_EN": "mask enable", "STATS_EN": "statistics enable",
                 "FB_EN": "forward-backward check enable", "PSET_HI": "parameter set, bit 1",
                 "CTX_PRIOR": "context prior", "CTX_UPDATE": "context update", "CAMERA": "camera"},
    "CTX_INVALIDATE": {"CAMERAS": "one bit per camera"},
    "CTX_STATE": {"VALID": "valid", "TAG": "tag"},
    "CTX_UPDATES": {"COUNT": "number of updates"},
    "CTX_SIZE": {"WIDTH": "width", "HEIGHT": "height"},
}


def field_segments(text):
    """Return (mask, description) for every field of a register description."""
    segments = []
    for segment in text.split(";"):
        segment = segment.strip()
        if not re.match(r"\d", segment) and ": " in segment:
            segment = segment.rsplit(": ", 1)[1]
        match = re.match(r"(\d+)(?::(\d+))?\s+(.*)", segment)
        if match:
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            segments.append((((1 << (high - low + 1)) - 1) << low, match.group(3)))
    return segments


def check_fields(results, values, name, entry):
    """Match each named header field with the one field of the specification it describes."""
    segments = field_segments(entry["fields"])
    for field, phrase in FIELD_PHRASES[name].items():
        found = [mask for mask, description in segments if description.startswith(phrase)]
        macro = f"DOF_{name}_{field}_MASK"
        results.check(len(found) == 1 and values.get(macro) == found[0],
                      f"{macro} = {values.get(macro)}, specification field '{phrase}' "
                      f"{[hex(mask) for mask in found]}")


def main():
    results = Results()
    print("test_dof_regs: reading the specification")
    registers, parameters, contexts, codes, flags, words, bases, context_bases, high_bits = \
        read_spec(results)
    results.check(len(registers) == 30, f"{len(registers)} global and job registers in the map")
    results.check(len(parameters) == 20, f"{len(parameters)} parameter registers in the map")
    results.check(len(contexts) == 6, f"{len(contexts)} context registers in the map")
    results.check(len(flags) == 8, f"{len(flags)} record flags in the specification")
    results.check(sum(len(numbers) for numbers, _ in words) == 32,
                  "statistics table covers 32 words")
    print("test_dof_regs: compiling the header")
    values = read_header(results)

    print("test_dof_regs: global and job registers")
    for name, entry in registers.items():
        implemented = field_bits(entry["fields"]) or None
        if name == "IRQ_ENABLE":
            implemented = field_bits(registers["IRQ_STATUS"]["fields"])
        if name.endswith("_HI"):
            results.check(values.get("DOF_JOB_ADDR_HI_MASK") == high_bits,
                          f"{name}: high address word bits")
            implemented = None
        if entry["access"] == "WO" and implemented is None:
            results.check(not masks_of(values, name), f"{name}: action register without fields")
            implemented = 0
        check_register(results, values, name, entry, f"DOF_REG_{name}", implemented)
    header_registers = {key[len("DOF_REG_"):] for key in values if key.startswith("DOF_REG_")}
    results.check(header_registers == set(registers),
                  f"header registers differ: {sorted(header_registers ^ set(registers))}")

    print("test_dof_regs: parameter sets")
    results.check(len(bases) == 4 and values.get("DOF_PSETS") == len(bases),
                  f"{len(bases)} parameter sets in the specification, DOF_PSETS "
                  f"{values.get('DOF_PSETS')}")
    for number, base in enumerate(bases):
        results.check(values.get(f"DOF_PSET{number}_BASE") == base, f"DOF_PSET{number}_BASE")
        if "WTIMEOUT" in parameters:
            results.check(values.get(f"PSET{number}") == base + parameters["WTIMEOUT"]["offset"],
                          f"DOF_REG_PSET addresses set {number}")
    match = re.search(r"set number\s+``2\*bit(\d+) \+ bit(\d+)``", SPEC.read_text())
    results.check(match is not None, "specification names the set number bits of JOB_CTRL")
    if match:
        set_bits = (1 << int(match.group(1))) | (1 << int(match.group(2)))
        results.check(values.get("JOB_CTRL_PSET3") == set_bits,
                      f"DOF_JOB_CTRL_PSET(3) = {values.get('JOB_CTRL_PSET3')}, "
                      f"specification {set_bits:#x}")
    for name, entry in parameters.items():
        implemented = field_bits(entry["fields"]) or None
        check_register(results, values, name, entry, f"DOF_PSET_{name}", implemented)
    header_parameters = {key[len("DOF_PSET_"):] for key in values if key.startswith("DOF_PSET_")}
    header_parameters -= {"SPAN"}
    results.check(header_parameters == set(parameters),
                  f"header parameters differ: {sorted(header_parameters ^ set(parameters))}")

    print("test_dof_regs: camera contexts")
    results.check(len(context_bases) == 4 and values.get("DOF_CAMERAS") == len(context_bases),
                  f"{len(context_bases)} contexts in the specification, DOF_CAMERAS "
                  f"{values.get('DOF_CAMERAS')}")
    if context_bases:
        results.check(values.get("DOF_CTX0_BASE") == context_bases[0], "DOF_CTX0_BASE")
    if "CTX_SIZE" in contexts:
        for camera, base in enumerate(context_bases):
            results.check(values.get(f"CTX{camera}") == base + contexts["CTX_SIZE"]["offset"],
                          f"DOF_REG_CTX addresses context {camera}")
    for name, entry in contexts.items():
        implemented = field_bits(entry["fields"]) or None
        if name.endswith("_HI"):
            implemented = None
        check_register(results, values, name, entry, f"DOF_{name}_OFFSET", implemented)
    header_contexts = {key[len("DOF_"):-len("_OFFSET")] for key in values
                       if key.startswith("DOF_CTX_") and key.endswith("_OFFSET")}
    results.check(header_contexts == set(contexts),
                  f"header contexts differ: {sorted(header_contexts ^ set(contexts))}")

    print("test_dof_regs: fields of the job, status and context registers")
    described = {**registers, **contexts}
    for name in FIELD_PHRASES:
        results.check(name in described, f"{name} in the register map")
        if name in described:
            check_fields(results, values, name, described[name])

    print("test_dof_regs: error codes")
    header_codes = sorted(value for key, value in values.items() if key.startswith("DOF_ERR_"))
    results.check(header_codes == sorted(codes), f"error codes {header_codes}, specification "
                  f"{sorted(codes)}")
    keywords = {"READ": "read error", "WRITE": "write response error", "WTIMEOUT": "timeout",
                "QUEUE_FULL": "queue full", "PARAM_BUSY": "parameter write refused",
                "DUP_TAG": "duplicate tag", "ILLEGAL": "illegal job", "ABORT_IGNORED": "abort ignored",
                "CHECK_READ": "read error in the forward-backward check stream",
                "CONTEXT_MISS": "context miss"}
    for suffix, phrase in keywords.items():
        code = values.get(f"DOF_ERR_{suffix}")
        results.check(code in codes and phrase in codes[code],
                      f"DOF_ERR_{suffix} = {code} is '{phrase}'")

    print("test_dof_regs: record flags")
    header_flags = {key[len("DOF_FLAG_"):]: value for key, value in values.items()
                    if key.startswith("DOF_FLAG_")}
    results.check(set(header_flags) == set(flags),
                  f"record flags differ: {sorted(set(header_flags) ^ set(flags))}")
    for name, bit in flags.items():
        results.check(header_flags.get(name) == 1 << bit,
                      f"DOF_FLAG_{name} = {header_flags.get(name)}, specification bit {bit}")
    match = re.search(r"\* - 63:56\s+- flags", SPEC.read_text())
    results.check(match is not None and values.get("DOF_RECORD_FLAGS_SHIFT") == 56,
                  "flags byte at record bits 63:56")

    print("test_dof_regs: statistics words")
    phrases = {"HIST_WORD": "magnitude histogram", "CONF_ZERO_WORD": "conf 0",
               "RESIDUAL_LO_WORD": "low and high words of the residual sum",
               "RESIDUAL_HI_WORD": "low and high words of the residual sum",
               "TAG_WORD": "the job tag", "GUARD_TILES_WORD": "divergence guard fired",
               "PRIOR_REJ_TILES_WORD": "prior was rejected",
               "OCCLUDED_WORD": "``OCCLUDED`` set",
               "UNCHECKED_WORD": "left unchecked or gave its read-error outcome",
               "PASS_LIMIT_TILES_WORD": "reached the pass limit",
               "SOURCE_WORD": "the resolved prior source"}
    content = {}
    for numbers, text in words:
        for number in numbers:
            content[number] = text
    for suffix, phrase in phrases.items():
        word = values.get(f"DOF_STATISTICS_{suffix}")
        results.check(word in content and phrase in content[word],
                      f"DOF_STATISTICS_{suffix} = {word} is '{phrase}'")
    histogram = [number for numbers, text in words if "histogram" in text for number in numbers]
    results.check(values.get("DOF_STATISTICS_HIST_BINS") == len(histogram),
                  f"DOF_STATISTICS_HIST_BINS, specification {len(histogram)} words")
    results.check(values.get("DOF_STATISTICS_WORDS") == len(content), "DOF_STATISTICS_WORDS")
    tag_row = content.get(values.get("DOF_STATISTICS_TAG_WORD"), "")
    row_fields = [((1 << (int(high) - int(low) + 1)) - 1) << int(low)
                  for high, low in re.findall(r"bits (\d+):(\d+)", tag_row)]
    results.check(row_fields == [values.get("DOF_STATISTICS_TAG_MASK"),
                                 values.get("DOF_STATISTICS_READ_ERR_TILES_MASK")],
                  f"statistics tag word fields {[hex(mask) for mask in row_fields]}")

    source_row = content.get(values.get("DOF_STATISTICS_SOURCE_WORD"), "")
    row_fields = [((1 << (int(high) - int(low or high) + 1)) - 1) << int(low or high)
                  for high, low in re.findall(r"bits? (\d+)(?::(\d+))?", source_row)]
    header_fields = [values.get(f"DOF_STATISTICS_{field}_MASK")
                     for field in ("CAMERA", "SOURCE", "MISS", "CONTEXT_TAG")]
    results.check(row_fields == header_fields,
                  f"statistics source word fields {[hex(mask) for mask in row_fields]}")
    sources = dict(re.findall(r"(\d) (none|address|context)", source_row))
    for number, name in sources.items():
        results.check(values.get(f"DOF_PRIOR_SOURCE_{name.upper()}") == int(number),
                      f"DOF_PRIOR_SOURCE_{name.upper()} is {number}")
    results.check(len(sources) == 3, f"{len(sources)} prior sources in statistics word 25")

    print(f"{results.passed} passed, {results.failed} failed")
    return 1 if results.failed else 0


if __name__ == "__main__":
    sys.exit(main())
