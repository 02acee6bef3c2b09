"""Gate-level forms of the partition's capture logic and its good-machine responses."""

import fcntl
import hashlib
import json
import os
import pathlib
import subprocess
import sys
from fractions import Fraction

import numpy as np

# kyupy's numba kernels take about 45 s to compile in every process, while the
# plain NumPy path simulates 1,024 rows of this cloud in well under a second.
os.environ.setdefault("NUMBA_DISABLE_JIT", "1")

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
OUT = ROOT / "build" / "cloud"

CHAINS = 256
X_SOURCES = 4
TP_GROUPS = 16
DOMAIN_CHAINS = 64

# Yosys gate types after abc -g, as (bench gate, invert input B)
GATES = {
    "$_AND_": ("AND", False),
    "$_NAND_": ("NAND", False),
    "$_OR_": ("OR", False),
    "$_NOR_": ("NOR", False),
    "$_XOR_": ("XOR", False),
    "$_XNOR_": ("XNOR", False),
    "$_ANDNOT_": ("AND", True),
    "$_ORNOT_": ("OR", True),
    "$_NOT_": ("NOT", False),
    "$_BUF_": ("BUF", False),
}

# Operation codes of the gate table, matched by lnl_tb_cloud_rows
TABLE_OPS = {"AND": 0, "NAND": 1, "OR": 2, "NOR": 3, "XOR": 4, "XNOR": 5, "ANDNOT": 6,
             "ORNOT": 7, "NOT": 8, "BUF": 9}

OPS = {
    "AND": lambda a, b: a & b,
    "NAND": lambda a, b: ~(a & b),
    "OR": lambda a, b: a | b,
    "NOR": lambda a, b: ~(a | b),
    "XOR": lambda a, b: a ^ b,
    "XNOR": lambda a, b: ~(a ^ b),
    "NOT": lambda a, b: ~a,
    "BUF": lambda a, b: a,
}

# Kept nets of the RTL that name every control point
POINT_NETS = ("point_net", "point_driven", "point_enable", "point_cell")


class Netlist:
    """Gates of the synthesized cloud in topological order over named nets."""

    def __init__(self, path):
        module = json.loads(pathlib.Path(path).read_text())["modules"]["lnl_tb_cloud"]
        self.names = {}
        ports = module["ports"]
        for index, bit in enumerate(ports["cell_value"]["bits"]):
            self.names[bit] = f"c{index}"
        for index, bit in enumerate(ports["x_source"]["bits"]):
            self.names[bit] = f"x{index}"
        for index, bit in enumerate(ports["tp_enable"]["bits"]):
            self.names[bit] = f"e{index}"
        self.outputs = [self._net(bit) for bit in ports["capture_value"]["bits"]]
        self.enable_bits = ports["tp_enable"]["bits"]
        self.cell_bits = ports["cell_value"]["bits"]
        netnames = module["netnames"]
        missing = [name for name in POINT_NETS if name not in netnames]
        if missing:
            raise ValueError(f"the cloud netlist lacks the kept point nets {missing}")
        self.point_bits = {name: netnames[name]["bits"] for name in POINT_NETS}
        self.gates = []
        for cell in module["cells"].values():
            kind, invert_b = GATES[cell["type"]]
            conn = cell["connections"]
            ins = [self._net(conn["A"][0])]
            if "B" in conn:
                ins.append(self._net(conn["B"][0]))
            self.gates.append((self._net(conn["Y"][0]), kind, ins, invert_b))
        self.gates = self._sorted(self.gates)

    def _net(self, bit):
        if bit in ("0", "1", 0, 1):
            return f"k{bit}"
        return self.names.setdefault(bit, f"n{bit}")

    @staticmethod
    def _sorted(gates):
        driver = {g[0]: g for g in gates}
        done, order = set(), []
        for gate in gates:
            stack = [(gate, False)]
            while stack:
                node, expanded = stack.pop()
                if node[0] in done:
                    continue
                if expanded:
                    done.add(node[0])
                    order.append(node)
                    continue
                stack.append((node, True))
                for name in node[2]:
                    if name in driver and name not in done:
                        stack.append((driver[name], False))
        return order

    def bench(self):
        """ISCAS89 text; constants and inverted inputs become explicit gates."""
        lines = [f"INPUT(c{i})" for i in range(CHAINS)]
        lines += [f"INPUT(x{i})" for i in range(X_SOURCES)]
        lines += [f"INPUT(e{i})" for i in range(TP_GROUPS)]
        lines += [f"OUTPUT(o{i})" for i in range(CHAINS)]
        lines += ["k0 = XOR(c0, c0)", "k1 = XNOR(c0, c0)"]
        for out, kind, ins, invert_b in self.read_gates():
            if invert_b:
                lines.append(f"{out}_b = NOT({ins[1]})")
                ins = [ins[0], f"{out}_b"]
            lines.append(f"{out} = {kind}({', '.join(ins)})")
        lines += [f"o{i} = BUF({net})" for i, net in enumerate(self.outputs)]
        return "\n".join(lines) + "\n"

    def read_gates(self):
        """Gates whose value reaches an output.

        kyupy 0.0.5 simulates wrong values in a netlist where a gate drives
        nothing, so the copies that abc keeps for the point nets are left out.
        """
        needed = {gate[0] for gate in self.cone(self.outputs)}
        return [gate for gate in self.gates if gate[0] in needed]

    def gate_table(self):
        """Gate table read by the partition model, one [ROWS-1:0] vector per net.

        Nets 0 to 255 are the chains, 256 to 259 the X sources, 260 and 261 the
        constants 0 and 1, 262 to 277 the test-point enables, and every gate
        output follows.
        """
        index = {f"c{i}": i for i in range(CHAINS)}
        index.update({f"x{i}": CHAINS + i for i in range(X_SOURCES)})
        index.update({"k0": CHAINS + X_SOURCES, "k1": CHAINS + X_SOURCES + 1})
        index.update({f"e{i}": CHAINS + X_SOURCES + 2 + i for i in range(TP_GROUPS)})
        inputs = len(index)
        for out, _, _, _ in self.gates:
            index.setdefault(out, len(index))
        lines = [f"nets {len(index)}", f"inputs {inputs}"]
        for out, kind, ins, invert_b in self.gates:
            code = TABLE_OPS[kind + ("NOT" if invert_b else "")]
            b = index[ins[1]] if len(ins) > 1 else 0
            lines.append(f"gate {code} {index[out]} {index[ins[0]]} {b}")
        lines += [f"out {i} {index[net]}" for i, net in enumerate(self.outputs)]
        return "\n".join(lines) + "\n"

    def support(self):
        """Cone inputs of every output, as sets of input names (cN, xN).

        The test-point enables are left out, because they are the same for every row.
        """
        cone = {}
        for out, _, ins, _ in self.gates:
            cone[out] = set().union(*({name} if name[0] in "cx" else cone.get(name, set())
                                      for name in ins))
        return [{net} if net[0] in "cx" else cone.get(net, set()) for net in self.outputs]

    def x_chains(self):
        """Chains whose capture cone contains an X source."""
        return [i for i, names in enumerate(self.support()) if any(n[0] == "x" for n in names)]

    def cone(self, nets):
        """Gates that drive the nets, in topological order."""
        driver = {gate[0]: gate for gate in self.gates}
        needed, stack = set(), [net for net in nets if net in driver]
        while stack:
            net = stack.pop()
            if net in needed:
                continue
            needed.add(net)
            stack += [name for name in driver[net][2] if name in driver and name not in needed]
        return [gate for gate in self.gates if gate[0] in needed]

    def exhaustive(self, nets, enables=0):
        """Values of the nets over every assignment of their cell and X-source inputs.

        Returns the input names, in the order of the bits of the row index, and
        one boolean vector of 2^k rows per net.
        """
        gates = self.cone(nets)
        driven = {gate[0] for gate in gates}
        names = {name for gate in gates for name in gate[2]} | set(nets)
        inputs = sorted((name for name in names if name[0] in "cx" and name not in driven),
                        key=lambda name: (name[0], int(name[1:])))
        if len(inputs) > 24:
            raise ValueError(f"{len(inputs)} inputs are too many to enumerate")
        rows = np.arange(1 << len(inputs), dtype=np.uint32)
        values = {name: ((rows >> bit) & 1).astype(bool) for bit, name in enumerate(inputs)}
        values["k0"] = np.zeros(rows.size, dtype=bool)
        values["k1"] = np.ones(rows.size, dtype=bool)
        for group in range(TP_GROUPS):
            values[f"e{group}"] = np.full(rows.size, bool(enables >> group & 1))
        for out, kind, ins, invert_b in gates:
            b = values[ins[1]] if len(ins) > 1 else None
            values[out] = OPS[kind](values[ins[0]], ~b if invert_b else b)
        return inputs, [values[net] for net in nets]

    def function_digest(self):
        """Digest of the truth table of every output over its own inputs, every group off."""
        digest = hashlib.sha256()
        for chain, net in enumerate(self.outputs):
            inputs, (values,) = self.exhaustive([net])
            digest.update(f"{chain}:{','.join(inputs)}:".encode())
            digest.update(np.packbits(values).tobytes())
        return digest.hexdigest()

    def points(self):
        """Every control point with its group, captured chains, rare value and probability.

        The probability is exact: the net is evaluated over every assignment of
        its inputs with every group off. The rare value is the one that the
        point drives onto the net while its group is on and its cell is 1, and
        the point must leave the net alone while its cell is 0. A point
        captures into the chains that its group changes only in rows where the
        point forces its net away from its value.
        """
        bits = self.point_bits
        supports = self.support()
        changed = {}
        result = []
        for index in range(len(bits["point_net"])):
            net = self._net(bits["point_net"][index])
            driven = self._net(bits["point_driven"][index])
            group = self.enable_bits.index(bits["point_enable"][index])
            cell_bit = bits["point_cell"][index]
            cell = None if cell_bit in ("0", "1") else f"c{self.cell_bits.index(cell_bit)}"
            watched = [net, driven] + ([cell] if cell else [])

            inputs, values = self.exhaustive(watched, enables=1 << group)
            on_net, on_driven = values[:2]
            forcing = values[2] if cell else np.ones(on_net.size, dtype=bool)
            forced = set(on_driven[forcing].tolist())
            if len(forced) != 1 or not np.array_equal(on_driven[~forcing], on_net[~forcing]):
                raise ValueError(f"point {index} does not force its net while its cell is set")
            rare = forced.pop()

            inputs, (plain,) = self.exhaustive([net])
            count = int(np.count_nonzero(plain == rare))

            if group not in changed:
                changed[group] = [chain for chain, out in enumerate(self.outputs)
                                  if not np.array_equal(self.exhaustive([out])[1][0],
                                                        self.exhaustive([out], enables=1 << group)[1][0])]
            chains = []
            for chain in changed[group]:
                if not set(inputs) | ({cell} if cell else set()) <= supports[chain]:
                    continue
                watched = [self.outputs[chain], net] + ([cell] if cell else [])
                _, off = self.exhaustive(watched)
                _, on = self.exhaustive(watched, enables=1 << group)
                active = (off[1] != rare) & (off[2] if cell else True)
                if not np.any((off[0] != on[0]) & ~active):
                    chains.append(chain)
            if not chains or len({chain // DOMAIN_CHAINS for chain in chains}) != 1:
                raise ValueError(f"point {index} reaches chains {chains}, not one domain")

            result.append({"point": index, "group": group, "domain": chains[0] // DOMAIN_CHAINS,
                           "chains": chains, "cell": None if cell is None else int(cell[1:]),
                           "rare": int(rare), "inputs": len(inputs),
                           "probability": Fraction(count, 1 << len(inputs))})
        return result


def ensure_built(out=OUT):
    """Run the cloud make target unless its products are current."""
    # Case tools run side by side, and make copies the cloud source into the
    # folder that Yosys reads, so one build runs at a time
    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        subprocess.run(["make", "-s", "-C", str(HERE), f"OUT={out}"], check=True)
    return out


_SIM = {}


def _simulator(rows):
    if rows not in _SIM:
        from kyupy import bench
        from kyupy.logic_sim import LogicSim

        out = ensure_built()
        circuit = bench.load(str(out / "cloud_netlist.bench"), name="lnl_tb_cloud")
        _SIM[rows] = (circuit, LogicSim(circuit, sims=rows, m=2))
    return _SIM[rows]


def enable_columns(count, enables):
    """The 16 group enables as (R, 16) columns, the same in every row."""
    if not 0 <= enables < 1 << TP_GROUPS:
        raise ValueError(f"test-point enables {enables:#x} are wider than {TP_GROUPS} groups")
    row = np.array([(enables >> g) & 1 for g in range(TP_GROUPS)], dtype=np.uint8)
    return np.repeat(row[None, :], count, axis=0)


def responses(rows, xsources=None, enables=0):
    """Captured values of every chain for each cell row, simulated by kyupy.

    rows is (R, 256) of 0/1, xsources (R, 4) of 0/1 (zero when omitted) and
    enables the 16-bit tp_enable vector. Returns (R, 256) uint8.
    """
    rows = np.asarray(rows, dtype=np.uint8)
    count = rows.shape[0]
    if xsources is None:
        xsources = np.zeros((count, X_SOURCES), dtype=np.uint8)
    xsources = np.asarray(xsources, dtype=np.uint8)
    circuit, sim = _simulator(count)
    values = np.concatenate([rows, xsources, enable_columns(count, enables)], axis=1)
    names = [f"c{i}" for i in range(CHAINS)] + [f"x{i}" for i in range(X_SOURCES)]
    names += [f"e{g}" for g in range(TP_GROUPS)]
    position = {node.name: index for index, node in enumerate(circuit.io_nodes)}
    sim.s[0] = 0
    for column, name in enumerate(names):
        packed = np.packbits(values[:, column], bitorder="little")
        sim.s[0, position[name], 0, :packed.size] = packed
    sim.s_to_c()
    sim.c_prop()
    sim.c_to_s()
    result = np.zeros((count, CHAINS), dtype=np.uint8)
    for chain in range(CHAINS):
        packed = sim.s[1, position[f"o{chain}"], 0]
        result[:, chain] = np.unpackbits(packed, bitorder="little")[:count]
    return result


def x_chains():
    """Chains that can capture an X (planted X sources); the encoder masks them."""
    out = ensure_built()
    return Netlist(out / "cloud_netlist.json").x_chains()


def capture(cells, steps, chain_count=CHAINS, xsource_fn=None, enables=0):
    """Apply a capture burst to the partition state.

    cells is (R, 256), the loaded cell rows. steps lists, in order, the set of
    domains pulsed in each capture cycle; every chain of a pulsed domain takes
    the cloud's value computed from the state before that cycle. Chains at or
    above chain_count are absent from the partition and read as zero.
    xsource_fn() returns the (R, 4) X-source values of one cycle (zero when
    omitted), and enables is the tp_enable vector of the burst.
    """
    state = np.array(cells, dtype=np.uint8, copy=True)
    state[:, chain_count:] = 0
    for domains in steps:
        xs = None if xsource_fn is None else xsource_fn()
        captured = responses(state, xs, enables)
        for domain in domains:
            span = slice(domain * DOMAIN_CHAINS, (domain + 1) * DOMAIN_CHAINS)
            state[:, span] = captured[:, span]
        state[:, chain_count:] = 0
    return state


def x_chains_after(steps, chain_count=CHAINS):
    """Chains that can hold an X after a capture burst, X spreading through later pulses."""
    support = Netlist(ensure_built() / "cloud_netlist.json").support()
    holding = set()
    for domains in steps:
        now = set(holding)
        for domain in domains:
            for chain in range(domain * DOMAIN_CHAINS, (domain + 1) * DOMAIN_CHAINS):
                names = support[chain]
                dirty = any(n[0] == "x" or (n[0] == "c" and int(n[1:]) in holding) for n in names)
                now.discard(chain)
                if dirty and chain < chain_count:
                    now.add(chain)
        holding = now
    return sorted(holding)


def capture_steps(descriptor):
    """Capture cycles of a descriptor as lists of pulsed domains, gaps left out."""
    mode = descriptor & 1
    enabled = (descriptor >> 1) & 0xF
    pulses = [((descriptor >> (5 + 2 * d)) & 3) + 1 for d in range(4)]
    if mode:
        depth = max(pulses[d] for d in range(4) if enabled >> d & 1)
        return [[d for d in range(4) if enabled >> d & 1 and pulses[d] > n] for n in range(depth)]
    order = [(descriptor >> (13 + 2 * i)) & 3 for i in range(4)]
    return [[d] for d in order if enabled >> d & 1 for _ in range(pulses[d])]


def point_report(points):
    """Text of control_points.txt, one line for each point."""
    lines = ["# point group domain cell rare probability inputs chains"]
    for point in points:
        cell = "forced" if point["cell"] is None else str(point["cell"])
        probability = point["probability"]
        lines.append(f"{point['point']} {point['group']} {point['domain']} {cell} {point['rare']} "
                     f"{probability.numerator}/{probability.denominator} {point['inputs']} "
                     f"{','.join(map(str, point['chains']))}")
    return "\n".join(lines) + "\n"


def read_point_report(path):
    """Points of a control_points.txt; a line that does not parse is an error."""
    points = []
    for line in pathlib.Path(path).read_text().splitlines():
        if line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 8:
            raise ValueError(f"bad line in {path}: {line}")
        numerator, denominator = (int(v) for v in fields[5].split("/"))
        points.append({"point": int(fields[0]), "group": int(fields[1]), "domain": int(fields[2]),
                       "cell": None if fields[3] == "forced" else int(fields[3]), "rare": int(fields[4]),
                       "probability": Fraction(numerator, denominator), "inputs": int(fields[6]),
                       "chains": [int(c) for c in fields[7].split(",")]})
    return points


def control_points():
    """Control points as the generator reported them beside the netlist."""
    return read_point_report(ensure_built() / "control_points.txt")


def main(out):
    out = pathlib.Path(out)
    netlist = Netlist(out / "cloud_netlist.json")
    (out / "cloud_netlist.bench").write_text(netlist.bench())
    (out / "cloud_gates.txt").write_text(netlist.gate_table())
    (out / "x_chains.txt").write_text("\n".join(map(str, netlist.x_chains())) + "\n")
    (out / "control_points.txt").write_text(point_report(netlist.points()))


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else OUT)
