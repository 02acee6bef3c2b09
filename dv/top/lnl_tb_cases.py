"""Case files of the top-level testbench, and the bring-up case for the stand-in top.

A case directory holds config.txt and final.txt (register operations through
the TAP), stream.txt (tick after the sync tick, stream word), events.txt
(cycles counted from the start cycle S), load_N.txt (slice j of pattern N
on line j, chain c in bit c) and toggles.txt (shift pulse and toggle count).
"""

import pathlib
import subprocess
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "cloud"))
sys.path.insert(0, str(HERE.parent / "model"))

import lnl_cloud  # noqa: E402
from lnl_model.toggles import ScanCells  # noqa: E402

CHAINS = 256
OUTPUTS = 16
SYNC_WORD = 0xB38F

REG_CTRL = 0x001
REG_STATUS = 0x002
REG_CYCLES_LO = 0x004
REG_SE_TIMING = 0x009
REG_STATIC_MASK = 0x018
REG_PROF_GEOMETRY = 0x091

D1 = [1] * 13 + [2, 2, 2]
D2 = [q + 2 for q in range(13)] + [4, 5, 6]


def compact_column(chain):
    q, r = divmod(chain, 16)
    return (1 << r) ^ (1 << (r + D1[q]) % 16) ^ (1 << (r + D2[q]) % 16)


def compact(bits, mask=None):
    """16 compacted outputs of one unload shift; bits and mask are 256 0/1 values."""
    out = 0
    for chain in range(CHAINS):
        if bits[chain] and not (mask is not None and mask[chain]):
            out ^= compact_column(chain)
    return out


def write_model_case(spec, out, value_flags, switches, extra=()):
    """Write one case with the reference model's case tool; return its directory.

    spec holds the case's seed, geometry and pattern count, and the options
    named in value_flags (with a value) and switches (without one).
    """
    args = [sys.executable, "-m", "lnl_model.cases", "top", "--seed", str(spec["seed"]),
            "--chains", str(spec["chains"]), "--length", str(spec["length"]),
            "--patterns", str(spec["patterns"]), "--capture", "cloud", "--out", str(out)]
    for flag in value_flags:
        if spec.get(flag) is not None:
            args += ["--" + flag.replace("_", "-"), str(spec[flag])]
    for flag in switches:
        if spec.get(flag):
            args.append("--" + flag.replace("_", "-"))
    args += list(extra)
    res = subprocess.run(args, cwd=HERE.parent / "model", capture_output=True, text=True)
    assert res.returncode == 0, res.stdout + res.stderr
    return out


class TopCase:
    """Builder of one case directory."""

    def __init__(self):
        self.config = []
        self.final = []
        self.stream = []
        self.events = []
        self.loads = {}
        self.first_count = CHAINS
        self.first_length = 1
        self.end = 0
        self.free = 0
        self.toggles = []

    def write_reg(self, ops, addr, data):
        ops.append(f"write {addr:03x} {data & 0xFFFFFFFF:08x}")

    def read_reg(self, ops, addr, data, mask=0xFFFFFFFF):
        ops.append(f"read {addr:03x} {data & 0xFFFFFFFF:08x} {mask:08x}")

    def poll_reg(self, ops, addr, data, mask):
        ops.append(f"poll {addr:03x} {data:08x} {mask:08x}")

    def load(self, cycle, pattern, chain_count, slices):
        slices = np.asarray(slices, dtype=np.uint8)
        self.loads[pattern] = slices
        self.events.append((cycle, f"load {cycle} {pattern} {chain_count} {len(slices)}"))

    def write(self, directory):
        path = pathlib.Path(directory)
        path.mkdir(parents=True, exist_ok=True)
        (path / "config.txt").write_text("\n".join(self.config) + "\n")
        (path / "final.txt").write_text("\n".join(self.final) + "\n")
        (path / "stream.txt").write_text("".join(f"{t} {w:04x}\n" for t, w in self.stream))
        lines = [f"geometry {self.first_count} {self.first_length}"]
        lines += [text for _, text in sorted(self.events, key=lambda e: e[0])]
        lines += [f"end {self.end}", f"free {self.free}"]
        (path / "events.txt").write_text("\n".join(lines) + "\n")
        for pattern, slices in self.loads.items():
            weights = 1 << np.arange(4, dtype=np.uint64)
            rows = []
            for slice_bits in slices:
                nibbles = slice_bits.reshape(-1, 4).astype(np.uint64) @ weights
                rows.append("".join(f"{int(n):x}" for n in nibbles[::-1]))
            (path / f"load_{pattern}.txt").write_text("\n".join(rows) + "\n")
        (path / "toggles.txt").write_text("".join(f"{pulse} {count}\n" for pulse, count in self.toggles))
        return path


def tp_lines(case_dir):
    """The (cycle, vector) pairs of a case's tp events."""
    lines = (pathlib.Path(case_dir) / "events.txt").read_text().splitlines()
    return [(int(line.split()[1]), int(line.split()[2], 16)) for line in lines if line.startswith("tp ")]


def expected_stop(launch, pipe, hold, error, pulses):
    """Scan-enable fall at the flops (a) and the first cycle with domain_clk
    following clk (m + 1) for a stop in cycle error near a committed LOS launch,
    by the stop rules of the interface specification. pulses are the pulse
    cycles of the same session without the stop."""
    last = max(p for p in pulses if p <= error + 1)
    if error <= launch - pipe - 2:
        # nothing committed yet, and scan_enable still high in e + 1
        fall = max(error + 2 + pipe, last + hold)
    else:
        fall = launch
    return fall, max(fall, error + 2, last + hold) + 1


def burst_unknown(rows, chain_count):
    """X flags after the stand-in's burst, one domain a cycle in order 0 to 3."""
    support = lnl_cloud.Netlist(lnl_cloud.ensure_built() / "cloud_netlist.json").support()
    unknown = np.zeros((rows, CHAINS), dtype=bool)
    for domain in range(4):
        before = unknown.copy()
        for chain in range(64 * domain, 64 * domain + 64):
            if chain >= chain_count:
                continue
            if any(name[0] == "x" for name in support[chain]):
                unknown[:, chain] = True
                continue
            inputs = [int(name[1:]) for name in support[chain] if name[0] == "c" and int(name[1:]) < chain_count]
            unknown[:, chain] = before[:, inputs].any(axis=1)
    return unknown


def first_shift_from(earliest):
    """First phase-2 cycle (S + 3 mod 4) at or after a cycle counted from S."""
    return earliest + (7 - earliest % 4) % 4


def stub_case(directory, chain_count=64, chain_length=16, setup=4, hold=4, seed=1, pipe=0):
    """One uncompressed LOC pattern as the stand-in top runs it. The stand-in
    always shifts first in S + 7, so Q + U must be at most 6."""
    if pipe + setup > 6:
        raise ValueError("the stand-in top needs Q + U of 6 or less")
    rng = np.random.default_rng(seed)
    case = TopCase()
    x_chains = lnl_cloud.x_chains_after([[0], [1], [2], [3]], chain_count)
    mask = np.zeros(CHAINS, dtype=np.uint8)
    mask[x_chains] = 1
    mask[chain_count:] = 1

    case.write_reg(case.config, REG_PROF_GEOMETRY, chain_count | chain_length << 16)
    case.write_reg(case.config, REG_SE_TIMING, setup | hold << 8 | pipe << 16)
    for word in range(8):
        bits = mask[32 * word:32 * word + 32]
        case.write_reg(case.config, REG_STATIC_MASK + word, int(bits @ (1 << np.arange(32))))
    case.read_reg(case.config, REG_PROF_GEOMETRY, chain_count | chain_length << 16)
    case.write_reg(case.config, REG_CTRL, 1)

    words = rng.integers(0, 1 << 16, chain_length)
    case.stream = [(j + 1, int(w)) for j, w in enumerate(words)]
    slices = np.array([[(int(w) >> (c % 16)) & 1 for c in range(CHAINS)] for w in words],
                      dtype=np.uint8)

    case.first_count = chain_count
    case.first_length = chain_length
    case.events.append((1 + pipe, f"se {1 + pipe} 1"))
    load_end = 4 * chain_length + 3
    for j in range(chain_length):
        case.events.append((4 * j + 7, f"shift {4 * j + 7}"))
    capture_first = load_end + hold + setup
    case.events.append((load_end + hold, f"se {load_end + hold} 0"))
    case.load(capture_first, 0, chain_count, slices)
    for domain in range(4):
        case.events.append((capture_first + domain,
                            f"capture {capture_first + domain} {1 << domain:x}"))
    last_capture = capture_first + 3
    case.events.append((last_capture + hold, f"se {last_capture + hold} 1"))

    cells = slices[::-1].copy()
    captured = lnl_cloud.capture(cells, [[0], [1], [2], [3]], chain_count)
    unload_first = first_shift_from(last_capture + hold + setup)

    # shift toggle counts, with the X flags of the burst from the cones
    used = np.arange(CHAINS) < chain_count
    scan = ScanCells(chain_length, np.zeros((chain_length + 1, CHAINS), dtype=bool), chain_count, chain_length)
    for j in range(chain_length):
        case.toggles.append((4 * j + 7, scan.shift(slices[j].astype(bool), used)))
    scan.capture(captured[::-1], burst_unknown(chain_length, chain_count)[::-1], chain_count, chain_length)
    for i in range(chain_length):
        case.toggles.append((unload_first + 4 * i, scan.shift(np.zeros(CHAINS, dtype=bool), used)))

    for i in range(chain_length):
        pulse = unload_first + 4 * i
        case.events.append((pulse, f"shift {pulse}"))
        value = compact(captured[chain_length - 1 - i], mask)
        case.events.append((pulse + 1, f"out {pulse + 1} {pulse + 4} {value:04x} ffff"))
    unload_last = unload_first + 4 * (chain_length - 1)
    case.events.append((unload_last + hold, f"se {unload_last + hold} 0"))
    case.free = unload_last + hold + 1
    case.end = case.free + 4

    case.poll_reg(case.final, REG_STATUS, 0x4, 0x4)
    case.read_reg(case.final, REG_CYCLES_LO, unload_last + 2)
    return case.write(directory)


if __name__ == "__main__":
    stub_case(sys.argv[1])

