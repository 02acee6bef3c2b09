"""The software register header agrees with the register map of the package and the specification."""

import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "include" / "lnl_regs.h"
SPEC = ROOT / "doc" / "interface.rst"

# Header macro for each package address; indexed registers take index 0
NAMES = {
    "ID": "LNL_REG_ID", "CTRL": "LNL_REG_CTRL", "STATUS": "LNL_REG_STATUS",
    "CYCLES_LO": "LNL_REG_CYCLES_LO", "CYCLES_HI": "LNL_REG_CYCLES_HI",
    "PATTERNS": "LNL_REG_PATTERNS", "STALLS": "LNL_REG_STALLS", "LBIST": "LNL_REG_LBIST",
    "SE_TIMING": "LNL_REG_SE_TIMING", "WATCHDOG": "LNL_REG_WATCHDOG", "SHIFTS": "LNL_REG_SHIFTS",
    "LBIST_SEED_LO": "LNL_REG_LBIST_SEED_LO", "LBIST_SEED_HI": "LNL_REG_LBIST_SEED_HI",
    "STREAM_SEED_LO": "LNL_REG_STREAM_SEED_LO", "STREAM_SEED_HI": "LNL_REG_STREAM_SEED_HI",
    "GOLDEN_LBIST_LO": "LNL_REG_GOLDEN_LBIST_LO", "GOLDEN_LBIST_HI": "LNL_REG_GOLDEN_LBIST_HI",
    "GOLDEN_FINAL_LO": "LNL_REG_GOLDEN_FINAL_LO", "GOLDEN_FINAL_HI": "LNL_REG_GOLDEN_FINAL_HI",
    "MISR_LO": "LNL_REG_MISR_LO", "MISR_HI": "LNL_REG_MISR_HI",
    "LBIST_MISR_LO": "LNL_REG_LBIST_MISR_LO", "LBIST_MISR_HI": "LNL_REG_LBIST_MISR_HI",
    "STATIC_MASK": "LNL_REG_STATIC_MASK(0)", "CHAIN_POLARITY": "LNL_REG_CHAIN_POLARITY(0)",
    "DESC": "LNL_REG_DESC(0)",
    "FAIL_LOG0": "LNL_REG_FAIL_LOG0", "FAIL_LOG1": "LNL_REG_FAIL_LOG1",
    "FAIL_LOG_STATUS": "LNL_REG_FAIL_LOG_STATUS", "VERSION": "LNL_REG_VERSION",
    "PROFILE_CTRL": "LNL_REG_PROFILE_CTRL",
    "PROFILE_STATUS": "LNL_REG_PROFILE_STATUS", "PROF_LEN_COUNT": "LNL_REG_PROF_LEN_COUNT(0)",
    "PROF_CELL": "LNL_REG_PROF_CELL(0)", "PROF_FAIL": "LNL_REG_PROF_FAIL",
    "PROF_GEOMETRY": "LNL_REG_PROF_GEOMETRY", "PROF_LOG2_LEN": "LNL_REG_PROF_LOG2_LEN(0)",
    "PROF_DICT": "LNL_REG_PROF_DICT(0)",
    "STREAM_BASE_LO": "LNL_REG_STREAM_BASE_LO", "STREAM_BASE_HI": "LNL_REG_STREAM_BASE_HI",
    "STREAM_WORDS": "LNL_REG_STREAM_WORDS", "STREAM_BURST": "LNL_REG_STREAM_BURST",
    "STREAM_TIMING": "LNL_REG_STREAM_TIMING", "STREAM_DRAIN": "LNL_REG_STREAM_DRAIN",
    "STREAM_STATUS": "LNL_REG_STREAM_STATUS", "BUS_ERROR_LO": "LNL_REG_BUS_ERROR_LO",
    "BUS_ERROR_HI": "LNL_REG_BUS_ERROR_HI", "IRQ_ENABLE": "LNL_REG_IRQ_ENABLE",
    "IRQ_STATUS": "LNL_REG_IRQ_STATUS", "TP_TABLE": "LNL_REG_TP_TABLE(0)",
    "TP_CTRL": "LNL_REG_TP_CTRL", "TP_STATUS": "LNL_REG_TP_STATUS",
}

# Interrupt bit macros for each source index of the package
IRQ_NAMES = {
    "DONE": "LNL_IRQ_DONE", "FAIL": "LNL_IRQ_FAIL", "ERROR": "LNL_IRQ_ERROR",
    "LOG_NOT_EMPTY": "LNL_IRQ_LOG_NOT_EMPTY", "LOG_OVERFLOW": "LNL_IRQ_LOG_OVERFLOW",
}


def package_addresses():
    text = (ROOT / "rtl" / "lnl_pkg.sv").read_text()
    found = re.findall(r"localparam logic \[11:0\] LNL_REG_(\w+) = 12'h([0-9A-Fa-f]+);", text)
    return {name: int(value, 16) for name, value in found}


def package_irq_bits():
    text = (ROOT / "rtl" / "lnl_pkg.sv").read_text()
    found = re.findall(r"localparam int unsigned LNL_IRQ_(\w+) = (\d+);", text)
    return {name: int(value) for name, value in found if name != "SOURCES"}


def header_values(expressions, tmp_path):
    body = "".join(f'  printf("%u\\n", (unsigned)({e}));\n' for e in expressions)
    source = tmp_path / "regs.c"
    source.write_text(f'#include <stdio.h>\n#include "lnl_regs.h"\nint main(void) {{\n{body}  return 0;\n}}\n')
    binary = tmp_path / "regs"
    subprocess.run(["cc", "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent), str(source),
                    "-o", str(binary)], check=True)
    out = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    return [int(v) for v in out.split()]


def test_addresses_match_package(tmp_path):
    package = package_addresses()
    assert set(package) == set(NAMES), "package and header name different registers"
    names = sorted(package)
    values = header_values([NAMES[n] for n in names], tmp_path)
    assert dict(zip(names, values)) == package


def test_field_macros(tmp_path):
    values = header_values([
        "LNL_DESC(LNL_DESC_LOC, 0xF, 0, 0xE4, 0)",
        "LNL_SE_TIMING(4, 4)",
        "LNL_PROF_GEOMETRY(256, 1024)",
        "LNL_LBIST(7, 63, 1, 15)",
    ], tmp_path)
    # descriptor reset value and SE_TIMING reset value of the specification
    assert values == [0x001C801E, 0x0404, 256 | 1024 << 16, 7 | 63 << 16 | 1 << 22 | 15 << 24]


def package_se_timing():
    """Field positions of SE_TIMING and the pipeline limit in the package."""
    text = (ROOT / "rtl" / "lnl_pkg.sv").read_text()
    found = dict(re.findall(r"localparam int unsigned LNL_(SE_TIMING_\w+_LSB|SE_PIPE_MAX|SE_PIPE_W|SE_W)"
                            r" = (\d+);", text))
    return {name: int(value) for name, value in found.items()}


def test_se_timing_matches_package(tmp_path):
    package = package_se_timing()
    setup, hold, pipe = (package[f"SE_TIMING_{f}_LSB"] for f in ("SETUP", "HOLD", "PIPE"))
    values = header_values(["LNL_SE_TIMING(64, 0)", "LNL_SE_TIMING(0, 64)",
                            "LNL_SE_TIMING_PIPE(LNL_SE_PIPE_MAX)", "LNL_SE_PIPE_MAX",
                            "LNL_SE_TIMING(4, 4) | LNL_SE_TIMING_PIPE(3)",
                            "LNL_SE_TIMING_PIPE_OF(LNL_SE_TIMING(64, 64) | LNL_SE_TIMING_PIPE(2))"],
                           tmp_path)
    assert values[:4] == [64 << setup, 64 << hold, package["SE_PIPE_MAX"] << pipe, package["SE_PIPE_MAX"]]
    # reset setup and hold of the specification with three pipeline stages
    assert values[4:] == [0x0003_0404, 2]
    # the fields do not overlap and the pipeline field holds its limit
    assert setup + package["SE_W"] <= hold and hold + package["SE_W"] <= pipe
    assert package["SE_PIPE_MAX"] < 1 << package["SE_PIPE_W"]


def test_apb_offsets(tmp_path):
    package = package_addresses()
    names = sorted(package)
    values = header_values([f"LNL_REG_BYTE({NAMES[n]})" for n in names], tmp_path)
    assert dict(zip(names, values)) == {n: 4 * a for n, a in package.items()}
    # paddr is 14 bits, so every offset fits below 0x4000
    assert max(values) < 0x4000


def test_interrupt_bits(tmp_path):
    package = package_irq_bits()
    assert set(package) == set(IRQ_NAMES)
    names = sorted(package)
    values = header_values([IRQ_NAMES[n] for n in names] + ["LNL_IRQ_ALL"], tmp_path)
    assert dict(zip(names, values[:-1])) == {n: 1 << b for n, b in package.items()}
    assert values[-1] == (1 << len(package)) - 1


def test_infield_field_macros(tmp_path):
    values = header_values([
        "LNL_STREAM_BURST(16, 4)",
        "LNL_STREAM_TIMING(16, 64)",
        "LNL_STREAM_BURST_RESET",
        "LNL_STREAM_TIMING_RESET",
        "LNL_STREAM_DRAIN_RESET",
        "LNL_STREAM_DELIVERED(0xABCDEF01u)",
        "LNL_LBIST(1, 0, 0, 0) | LNL_LBIST_ONLY",
    ], tmp_path)
    # reset values of the specification: burst 16, outstanding 4, P 16, D 64, drain 1024
    assert values == [0x0410, 0x0040_0010, 0x0410, 0x0040_0010, 1024, 0xABCDEF, 0x8000_0001]


def package_stream_limits():
    text = (ROOT / "rtl" / "lnl_pkg.sv").read_text()
    found = dict(re.findall(r"localparam int unsigned LNL_(PREFETCH_DEPTH|BURST_MAX|OUTSTANDING_MAX)"
                            r" = ([^;]+);", text))
    depth = int(found["PREFETCH_DEPTH"])
    burst = found["BURST_MAX"].strip()
    burst = depth // 2 if burst == "LNL_PREFETCH_DEPTH / 2" else int(burst)
    return depth, burst, int(found["OUTSTANDING_MAX"])


def test_stream_limits_match_package(tmp_path):
    depth, burst, outstanding = package_stream_limits()
    values = header_values(["LNL_STREAM_PREFETCH_WORDS", "LNL_STREAM_BURST_MAX",
                            "LNL_STREAM_OUTSTANDING_MAX"], tmp_path)
    assert values == [depth, burst, outstanding]
    # two of the longest bursts fit the prefetch FIFO, so the next burst is
    # requested while the one before is still being delivered
    assert 2 * burst <= depth


def package_release():
    """Major and minor number of the package's version constant, and its IDCODE."""
    text = (ROOT / "rtl" / "lnl_pkg.sv").read_text()
    major, minor = re.search(r"LNL_VERSION = '\{major: 16'd(\d+), minor: 16'd(\d+)\};", text).groups()
    part = re.search(r"LNL_IDCODE_PART = 16'h([0-9A-Fa-f]+);", text).group(1)
    maker = re.search(r"LNL_IDCODE_MANUFACTURER = 11'h([0-9A-Fa-f]+);", text).group(1)
    idcode = (int(major) & 0xF) << 28 | int(part, 16) << 12 | int(maker, 16) << 1 | 1
    return int(major), int(minor), idcode


def test_version_matches_package(tmp_path):
    major, minor, idcode = package_release()
    # release 1.4, whose IDCODE carries the major number only and so is that of 1.0
    assert (major, minor) == (1, 4)
    assert idcode == 0x1A4E1C01
    values = header_values(["LNL_VERSION_VALUE", "LNL_VERSION_MAJOR(LNL_VERSION_VALUE)",
                            "LNL_VERSION_MINOR(LNL_VERSION_VALUE)", "LNL_IDCODE_VALUE",
                            "LNL_IDCODE_VALUE >> 28"], tmp_path)
    assert values == [major << 16 | minor, major, minor, idcode, major]


def spec_registers():
    """Rows of the specification's register tables: address text, name, access and fields."""
    rows = []
    lines = SPEC.read_text().splitlines()
    for start, line in enumerate(lines):
        if line.strip() != ".. list-table::":
            continue
        header = [text.strip() for text in lines[start + 3:start + 7]]
        if header != ["* - Address", "- Name", "- Access", "- Fields"]:
            continue
        cells = []
        for text in lines[start + 7:]:
            stripped = text.strip()
            if stripped.startswith("* - "):
                cells.append([stripped[4:]])
            elif stripped.startswith("- "):
                cells[-1].append(stripped[2:])
            elif stripped and text.startswith("       "):
                cells[-1][-1] += " " + stripped
            else:
                break
        rows += [tuple(row) for row in cells]
    assert rows, "no register table found in the specification"
    return rows


def spec_addresses():
    """Header expression and address for every word the specification's tables map."""
    found = {}
    for address, name, _access, _fields in spec_registers():
        span = re.fullmatch(r"0x([0-9A-F]{3}) to 0x([0-9A-F]{3})", address)
        pair = re.fullmatch(r"0x([0-9A-F]{3}), 0x([0-9A-F]{3})", address)
        single = re.fullmatch(r"0x([0-9A-F]{3})", address)
        if span:
            first, last = int(span.group(1), 16), int(span.group(2), 16)
            for index in range(last - first + 1):
                found[f"LNL_REG_{name}({index})"] = first + index
        elif pair:
            found[f"LNL_REG_{name}_LO"] = int(pair.group(1), 16)
            found[f"LNL_REG_{name}_HI"] = int(pair.group(2), 16)
        else:
            assert single, f"address {address!r} of {name} not understood"
            found[f"LNL_REG_{name}"] = int(single.group(1), 16)
    return found


def spec_fields(name):
    """Bit fields of one register as {field: (high, low)}, from its fields text."""
    text = next(fields for _address, row, _access, fields in spec_registers() if row == name)
    text = text.split(": ", 1)[-1]
    fields = {}
    for item in text.split(", "):
        item = re.sub(r" \([^)]*\)$", "", item)
        match = re.fullmatch(r"(\d+)(?::(\d+))? ([A-Za-z0-9_ ]+)", item)
        assert match, f"field {item!r} of {name} not understood"
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        fields[match.group(3)] = (high, low)
    return fields


def test_addresses_match_specification(tmp_path):
    spec = spec_addresses()
    # CHAIN_POLARITY holds chains 32i to 32i + 31 at 0x060 + i
    assert [spec[f"LNL_REG_CHAIN_POLARITY({i})"] for i in range(8)] == list(range(0x060, 0x068))
    names = sorted(spec)
    values = header_values(names, tmp_path)
    assert dict(zip(names, values)) == spec
    # every package register is in the specification, ranges from their first word
    package = package_addresses()
    assert {NAMES[n]: a for n, a in package.items()} == {
        n: a for n, a in spec.items() if n in NAMES.values()}


def test_fail_log_fields_match_specification(tmp_path):
    log0 = spec_fields("FAIL_LOG0")
    log1 = spec_fields("FAIL_LOG1")
    assert log1 == {"pattern number": (15, 0), "pass": (19, 16), "diagnose": (20, 20)}
    # an entry of pass 11 of a diagnosis pattern, with every unused bit set
    fields = {"pattern number": 0xA5C3, "pass": 11, "diagnose": 1}
    word = sum(value << log1[field][1] for field, value in fields.items())
    used = sum(((1 << (high - low + 1)) - 1) << low for high, low in log1.values())
    noisy = word | (~used & 0xFFFFFFFF)
    expressions = []
    for value in (word, noisy):
        expressions += [f"LNL_FAIL_LOG1_PATTERN({value}u)", f"LNL_FAIL_LOG1_PASS({value}u)",
                        f"!!({value}u & LNL_FAIL_LOG1_DIAGNOSE)"]
    expressions += ["LNL_FAIL_LOG1_DIAGNOSE", "LNL_FAIL_LOG1_PASS(LNL_FAIL_LOG1_DIAGNOSE)",
                    "LNL_FAIL_LOG0_MISMATCH(0xFFFFFFFFu)", "LNL_FAIL_LOG0_SHIFT(0xFFFFFFFFu)",
                    "LNL_FAIL_LOG0_VALID"]
    values = header_values(expressions, tmp_path)
    assert values[:6] == [0xA5C3, 11, 1, 0xA5C3, 11, 1]
    assert values[6:8] == [1 << log1["diagnose"][1], 0]
    assert values[8:] == [(1 << (log0["mismatch mask"][0] + 1)) - 1,
                          (1 << (log0["unload shift"][0] - log0["unload shift"][1] + 1)) - 1,
                          1 << log0["valid"][1]]


def test_version_matches_specification(tmp_path):
    text = next(fields for _a, name, _x, fields in spec_registers() if name == "VERSION")
    value, major, minor = re.search(r"0x([0-9A-F]{8}) for release (\d+)\.(\d+)", text).groups()
    assert (int(major), int(minor)) == (1, 4)
    values = header_values(["LNL_VERSION_VALUE", "LNL_IDCODE_VALUE"], tmp_path)
    assert values == [int(value, 16), 0x1A4E1C01]
    # IDCODE's version field holds the major number of VERSION
    assert values[1] >> 28 == int(value, 16) >> 16


def test_chain_and_diagnosis_macros(tmp_path):
    chains = [0, 31, 32, 37, 199, 255]
    expressions = [f"LNL_REG_CHAIN_POLARITY(LNL_CHAIN_WORD({c}u))" for c in chains]
    expressions += [f"LNL_CHAIN_BIT({c}u)" for c in chains]
    # the specification's example: 200 chains of 1,024 cells, and the captured
    # bit of cell 100 in chain 37 shown in pass 2 at output 5 in shift 923
    expressions += ["LNL_DIAG_PASSES(200u)", "LNL_DIAG_PASSES(1u)", "LNL_DIAG_PASSES(16u)",
                    "LNL_DIAG_PASSES(17u)", "LNL_DIAG_PASSES(256u)", "LNL_DIAG_CHAIN(2u, 5u)",
                    "LNL_DIAG_CELL(1024u, 923u)", "LNL_DIAG_CHAIN(12u, 7u)"]
    values = header_values(expressions, tmp_path)
    n = len(chains)
    assert values[:n] == [0x060 + c // 32 for c in chains]
    assert values[n:2 * n] == [1 << (c % 32) for c in chains]
    assert values[2 * n:] == [13, 1, 1, 2, 16, 37, 100, 199]


def package_tp():
    """Test-point sizes of the package, and the fields of its TP_TABLE entry and TP_STATUS
    types as {field: (high, low)}, the first field of a packed struct at the top."""
    text = (ROOT / "rtl" / "lnl_pkg.sv").read_text()
    sizes = {name: int(value) for name, value in
             re.findall(r"localparam int unsigned LNL_(TP_\w+) = (\d+);", text)}

    def layout(type_name):
        body = re.search(r"typedef struct packed \{([^}]*)\} " + type_name + ";", text).group(1)
        widths = []
        for width, name in re.findall(r"logic\s*(\[[^\]]+\])?\s*(\w+);", body):
            match = re.fullmatch(r"\[(?:LNL_(\w+)-1|(\d+)):0\]", width) if width else None
            assert width == "" or match, f"width {width} of {name} not understood"
            bits = 1 if not width else sizes[match.group(1)] if match.group(1) else int(match.group(2)) + 1
            widths.append((name, bits))
        fields, low = {}, sum(bits for _name, bits in widths)
        for name, bits in widths:
            low -= bits
            fields[name] = (low + bits - 1, low)
        return fields

    return sizes, layout("lnl_tp_entry_t"), layout("lnl_tp_status_t")


def test_tp_fields_match_package(tmp_path):
    sizes, entry, status = package_tp()
    assert entry == {"start": (31, 16), "enables": (15, 0)}
    assert status == {"stream": (19, 19), "entry": (18, 16), "enables": (15, 0)}
    values = header_values([
        "LNL_TP_GROUPS", "LNL_TP_ENTRIES", "LNL_TP_PHASES_MIN", "LNL_TP_PHASES_MAX",
        "LNL_TP_CTRL_RESET", "LNL_TP_CTRL_PHASES(0xFFFFFFF5u)",
        "LNL_TP_ENTRY(0xA5C3u, 0x0030u)", "LNL_TP_ENTRY(0x1FFFFu, 0x1FFFFu)",
        "LNL_TP_ENTRY_START(0xA5C30030u)", "LNL_TP_ENTRY_ENABLES(0xA5C30030u)",
        "LNL_TP_GROUP(15)", "LNL_TP_STATUS_STREAM", "LNL_TP_STATUS_ENTRY(0x000DA5C3u)",
        "LNL_TP_STATUS_ENABLES(0x000DA5C3u)",
        "LNL_REG_TP_TABLE(LNL_TP_ENTRIES - 1u)",
    ], tmp_path)
    assert values[:5] == [sizes["TP_GROUPS"], sizes["TP_ENTRIES"], 1, sizes["TP_ENTRIES"], 1]
    # the phase count field holds P = 8
    assert values[5] == 5 and sizes["TP_ENTRIES"] < 1 << sizes["TP_PHASES_W"]
    assert values[6:10] == [0xA5C3 << entry["start"][1] | 0x0030 << entry["enables"][1],
                            0xFFFFFFFF, 0xA5C3, 0x0030]
    assert values[10] == 1 << (sizes["TP_GROUPS"] - 1)
    # stream header entry 5 with groups 0, 1, 6, 7, 8, 10, 13, 15 on
    assert values[11:14] == [1 << status["stream"][1], 5, 0xA5C3]
    assert values[14] == package_addresses()["TP_TABLE"] + sizes["TP_ENTRIES"] - 1


def test_tp_status_matches_specification():
    fields = spec_fields("TP_STATUS")
    _sizes, _entry, status = package_tp()
    assert list(fields.values()) == [status["enables"], status["entry"], status["stream"]]


def field_mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def package_text():
    return (ROOT / "rtl" / "lnl_pkg.sv").read_text()


def package_int(name):
    return int(re.search(rf"localparam int unsigned {name} = (\d+);", package_text()).group(1))


def test_lbist_fields_match_specification(tmp_path):
    fields = spec_fields("LBIST")
    assert fields == {"pattern count N": (15, 0), "cell tap": (21, 16), "inverted": (22, 22),
                      "capture code": (27, 24), "hold rate k": (29, 28), "only": (31, 31)}
    hold_w, hold_max = package_int("LNL_LBIST_HOLD_W"), package_int("LNL_LBIST_HOLD_MAX")
    assert (hold_w, hold_max) == (2, 3)
    values = header_values([
        "LNL_LBIST(0xFFFFFFFFu, 0, 0, 0)", "LNL_LBIST(0, 0xFFFFFFFFu, 0, 0)",
        "LNL_LBIST(0, 0, 0xFFFFFFFFu, 0)", "LNL_LBIST(0, 0, 0, 0xFFFFFFFFu)",
        "LNL_LBIST_HOLD(0xFFFFFFFFu)", "LNL_LBIST_ONLY", "LNL_LBIST_HOLD_MAX",
        "LNL_LBIST(100, 5, 1, 2) | LNL_LBIST_HOLD(2) | LNL_LBIST_ONLY",
    ] + [f"LNL_LBIST_HOLD_OF(LNL_LBIST(0xFFFF, 63, 1, 15) | LNL_LBIST_HOLD({k}))" for k in range(4)]
      + [f"LNL_LBIST_HOLD_OF(~LNL_LBIST_HOLD(3) | LNL_LBIST_HOLD({k}))" for k in range(4)],
        tmp_path)
    order = ["pattern count N", "cell tap", "inverted", "capture code", "hold rate k", "only"]
    assert values[:6] == [field_mask(*fields[name]) for name in order]
    assert values[6] == hold_max and hold_max == (1 << hold_w) - 1
    assert values[7] == 100 | 5 << 16 | 1 << 22 | 2 << 24 | 2 << 28 | 1 << 31
    # the hold rate reads back from any LBIST word, and no other field reaches it
    assert values[8:12] == [0, 1, 2, 3] and values[12:] == [0, 1, 2, 3]
    # bits 23 and 30 are held by no field
    used = 0
    for mask in values[:6]:
        assert used & mask == 0
        used |= mask
    assert ~used & 0xFFFFFFFF == 1 << 23 | 1 << 30


def spec_cell_fields():
    """Fields of one PROF_CELL byte, from the parenthesis of its row."""
    text = next(fields for _a, name, _x, fields in spec_registers() if name == "PROF_CELL")
    inner = re.search(r"\(([^)]*)\)$", text).group(1)
    fields = {}
    for item in inner.split(", "):
        name, bits = item.split(" ")
        high, _, low = bits.partition(":")
        fields[name] = (int(high), int(low or high))
    return fields


def package_cell_entry():
    """Bit positions of the package's cell table entry, hold at the top."""
    text = package_text()
    entry = re.search(r"typedef struct packed \{([^}]*)\} lnl_cell_entry_t;", text).group(1)
    cell = re.search(r"typedef struct packed \{([^}]*)\} lnl_cell_t;", text).group(1)
    members = re.findall(r"(\w+)\s+(\w+);", entry)
    assert members[0] == ("logic", "hold") and [kind for kind, _name in members[1:]] == ["lnl_cell_t"]
    assert re.findall(r"logic\s*(\[[^\]]+\])?\s*(\w+);", cell) == [
        ("", "inverted"), ("[LNL_TAP_W-1:0]", "tap")]
    tap_w = package_int("LNL_TAP_W")
    return {"tap": (tap_w - 1, 0), "inverted": (tap_w, tap_w), "hold": (tap_w + 1, tap_w + 1)}


def test_cell_fields_match_specification(tmp_path):
    fields = spec_cell_fields()
    assert fields == {"tap": (5, 0), "inverted": (6, 6), "hold": (7, 7)}
    assert package_cell_entry() == fields
    values = header_values([
        "LNL_CELL(0xFFFFFFFFu, 0)", "LNL_CELL(0, 0xFFFFFFFFu)", "LNL_CELL_HOLD",
        "LNL_CELL(37, 1) | LNL_CELL_HOLD",
        "LNL_CELL_SHIFT(0u)", "LNL_CELL_SHIFT(5u)", "LNL_CELL_SHIFT(30u)", "LNL_CELL_SHIFT(31u)",
        "LNL_REG_PROF_CELL(31u >> 2)",
        "(LNL_CELL(12, 0) | LNL_CELL_HOLD) << LNL_CELL_SHIFT(6u)",
    ], tmp_path)
    assert values[:3] == [field_mask(*fields[name]) for name in ("tap", "inverted", "hold")]
    assert values[3] == 0xE5
    assert values[4:8] == [0, 8, 16, 24]
    # cell 31 is the top byte of the last PROF_CELL word, and cell 6 byte 2 of the second
    assert values[8] == 0x08F
    assert values[9] == 0x8C << 16


def test_prof_fail_fields_match_specification(tmp_path):
    fields = spec_fields("PROF_FAIL")
    assert fields == {"fail_cluster": (4, 0), "fail_block": (12, 8), "hold_block": (20, 16),
                      "hold_block_enable": (24, 24)}
    index_w = package_int("LNL_INDEX_W")
    for name in ("fail_cluster", "fail_block", "hold_block"):
        high, low = fields[name]
        assert high - low + 1 == index_w
    values = header_values([
        "LNL_PROF_FAIL(0xFFFFFFFFu, 0)", "LNL_PROF_FAIL(0, 0xFFFFFFFFu)",
        "LNL_PROF_HOLD_BLOCK(0xFFFFFFFFu) & ~LNL_PROF_HOLD_BLOCK_ENABLE",
        "LNL_PROF_HOLD_BLOCK_ENABLE", "LNL_PROF_HOLD_BLOCK(0u)",
        "LNL_PROF_FAIL(31, 30) | LNL_PROF_HOLD_BLOCK(29)",
    ], tmp_path)
    assert values[:4] == [field_mask(*fields[name]) for name in
                          ("fail_cluster", "fail_block", "hold_block", "hold_block_enable")]
    # hold block 0 is a real index, told apart from no hold block by the enable
    assert values[4] == 1 << 24
    assert values[5] == 31 | 30 << 8 | 29 << 16 | 1 << 24


def spec_refusal_reasons():
    """Refusal reasons of PROFILE_STATUS as {number: name}."""
    text = next(fields for _a, name, _x, fields in spec_registers() if name == "PROFILE_STATUS")
    inner = re.search(r"refusal reason \(([^)]*)\)", text).group(1)
    reasons = {}
    for item in inner.split(", "):
        match = re.fullmatch(r"(\d+) ([A-Za-z0-9_ ]+)", item)
        if match:
            reasons[int(match.group(1))] = match.group(2)
        else:
            assert item == "the first that fails in this order", f"reason {item!r} not understood"
    return reasons


def test_refusal_reasons_match_package(tmp_path):
    spec = spec_refusal_reasons()
    assert spec == {1: "symbol count", 2: "Kraft sum", 3: "log2_len", 4: "fail index",
                    5: "chain_count", 6: "chain_length", 7: "hold block"}
    package = {name: int(value) for name, value in
               re.findall(r"LNL_COMMIT_(\w+)\s*= 4'd(\d+)", package_text()) if name != "OK"}
    names = {1: "SYMBOLS", 2: "KRAFT", 3: "LOG2_LEN", 4: "FAIL_INDEX", 5: "CHAIN_COUNT",
             6: "CHAIN_LENGTH", 7: "HOLD_BLOCK"}
    assert package == {name: number for number, name in names.items()}
    values = header_values([f"LNL_REASON_{names[n]}" for n in sorted(names)]
                           + ["LNL_PROFILE_REASON(0x0000F100u)", "LNL_PROFILE_REASON(0x00007102u)"],
                           tmp_path)
    assert values[:-2] == sorted(names)
    assert values[-2:] == [15, 7]
