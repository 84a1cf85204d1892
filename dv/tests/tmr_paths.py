# ============================================================================
# tmr_paths.py : triplicated registers and single-copy upsets
# ============================================================================

import json
import os
import random
import subprocess
from collections import Counter, defaultdict
from itertools import product

from cocotb.handle import HierarchyArrayObject, HierarchyObject

from ram_paths import resolve

TMR_MODULE = "ino_tmr_reg"
COPIES = ("u_copy_0", "u_copy_1", "u_copy_2")
COPY_STATE = "q_r"

# Unit of the register port, whose instances are upset in every transfer phase
PORT_UNIT = "u_regs"

TB_TOP = "ino_rxd_tb"
DUT = "u_dut"
PARAMETERS = ("PIXELS", "IN_BANDS", "DET_BANDS", "LANES", "BLOCK_LINES",
              "WINDOW_BLOCKS", "FIFO_WORDS", "SEGMENTS")

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))


# ============================================================================
# Instances in the simulator's hierarchy
# ============================================================================
def discover(root, prefix=""):
    """paths of every ino_tmr_reg instance below root, by walking the hierarchy"""
    found = []
    for child in root:
        if not isinstance(child, (HierarchyObject, HierarchyArrayObject)):
            continue
        name = child._name
        path = f"{prefix}.{name}" if prefix else name
        if isinstance(child, HierarchyArrayObject):
            for element in child:
                found += discover(element, f"{prefix}.{element._name}" if prefix
                                  else element._name)
            continue
        if child._def_name == TMR_MODULE:
            found.append(path)
        else:
            found += discover(child, path)
    return found


def copy_states(top, path):
    instance = resolve(top, path)
    return [getattr(getattr(instance, copy), COPY_STATE) for copy in COPIES]


def state_width(handle):
    return len(handle)


# ============================================================================
# Instances in the elaborated design
# ============================================================================
# The listing comes from an elaboration of the simulated file list with the
# build's parameters, so that it is made afresh for every run and holds no
# name written by hand. Instance caching is off because a cached body would
# stand for every instance of the same parameters.
def elaborate(out_dir, params, filelist=None):
    """{path below the DUT: WIDTH} of every ino_tmr_reg instance, and the listing file"""
    filelist = filelist or os.environ.get("TB_FILELIST") or os.path.join(ROOT, "dv", "tb", "tb.f")
    ast = os.path.join(out_dir, "tmr_elab.json")
    command = ["slang", "-q", "-F", filelist, "--top", TB_TOP, "--disable-instance-caching",
               "--ast-json", ast]
    for name in PARAMETERS:
        command += ["-G", f"{name}={params[name]}"]
    done = subprocess.run(command, capture_output=True, text=True, check=False)
    if done.returncode != 0:
        raise RuntimeError(f"elaboration failed ({done.returncode}): {done.stderr[-2000:]}")
    with open(ast) as handle:
        design = json.load(handle)["design"]
    os.remove(ast)

    found = {}
    for member in design["members"]:
        if member.get("kind") == "Instance" and member["name"] == TB_TOP:
            _instances(member["body"], [], found)
    prefix = DUT + "."
    found = {path[len(prefix):]: width for path, width in found.items()
             if path.startswith(prefix)}
    listing = os.path.join(out_dir, "tmr_instances.txt")
    with open(listing, "w") as handle:
        for path in sorted(found):
            handle.write(f"{path} {found[path]}\n")
    return found, listing


def _parameter(body, name):
    for member in body.get("members", []):
        if member.get("kind") == "Parameter" and member.get("name") == name:
            return int(member["value"])
    return None


def _instances(scope, path, found):
    for member in scope.get("members", []):
        kind = member.get("kind")
        if kind == "Instance":
            body = member["body"]
            here = path + [member["name"]]
            if body.get("name") == TMR_MODULE:
                found[".".join(here)] = _parameter(body, "WIDTH")
            else:
                _instances(body, here, found)
        elif kind == "GenerateBlock":
            if not member.get("isUninstantiated"):
                _instances(member, path + [member["name"]], found)
        elif kind == "GenerateBlockArray":
            variable = member.get("loopVariable", "").split()[-1]
            for block in member.get("members", []):
                if block.get("kind") != "GenerateBlock" or block.get("isUninstantiated"):
                    continue
                index = _parameter(block, variable)
                _instances(block, path + [f"{member['name']}[{index}]"], found)


# ============================================================================
# Single-copy upsets
# ============================================================================
def bit_ranges(bits):
    """sorted bit numbers as ranges, for example 0-3, 7"""
    ranges = []
    for bit in sorted(bits):
        if ranges and bit == ranges[-1][1] + 1:
            ranges[-1][1] = bit
        else:
            ranges.append([bit, bit])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in ranges)


class TmrUpsets:
    """one bit of one copy at a time, from a shuffled pass and directed picks

    A pass takes one random bit of every instance first, so that a short run
    still reaches every register, and then the other copy bits, each part in
    a shuffled order. Every DIRECTED_EVERY-th upset takes instead a copy bit
    that has not been upset yet, from the free instance with the most such
    bits left, and one copy of every bit of an instance is taken before the
    other two. The widest registers are therefore worked off from the start
    and do not crowd the end of the run, where each can take only one upset
    in GAP cycles. Once the first pass is used up, every upset is directed
    until no copy bit is left. While the register port is in the middle of a
    transfer, an instance of its unit that has not been upset in that phase
    goes first. An instance is not hit again within GAP cycles of its last
    upset, so two copies of one register are never upset together, and a
    bit that waits for its instance is taken later.
    """

    GAP = 16
    DIRECTED_EVERY = 3

    def __init__(self, dut, seed):
        self.top = getattr(dut, DUT)
        self.paths = sorted(discover(self.top))
        self.states = {p: copy_states(self.top, p) for p in self.paths}
        self.widths = {p: state_width(self.states[p][0]) for p in self.paths}
        self.port_paths = [p for p in self.paths if p.split(".")[0] == PORT_UNIT]
        self.port_set = set(self.port_paths)
        self.total_bits = sum(self.widths.values())
        self.rng = random.Random(seed)
        self.order = []
        self.taken = set()
        self.passes = 0
        self.last = {}
        self.log = []
        self.unknown = 0
        self.missed = []
        self.picks = Counter()

        # Copy bits never upset, by instance. Each list holds one copy of
        # every bit and then the other two copies, both parts shuffled, and
        # is taken from its end.
        self.untried = {}
        for path in self.paths:
            first = [(self.rng.randrange(len(COPIES)), bit) for bit in range(self.widths[path])]
            rest = [(copy, bit) for copy, bit in product(range(len(COPIES)),
                                                         range(self.widths[path]))
                    if copy != first[bit][0]]
            self.rng.shuffle(first)
            self.rng.shuffle(rest)
            self.untried[path] = rest[::-1] + first[::-1]
        self.left = {path: len(self.untried[path]) for path in self.paths}
        self.hit = set()

        # Landed upsets, by register bit and by copy bit
        self.flipped = set()
        self.flipped_copies = set()
        self.all_flipped = None
        self.all_copies_flipped = None

        # Register port instances by transfer phase
        self.phase_hits = defaultdict(set)
        self.phase_upsets = Counter()
        self.phase_port_upsets = Counter()
        self.pending = ()

    @property
    def bits(self):
        return self.total_bits

    @property
    def copy_bits(self):
        return len(COPIES) * self.total_bits

    def _free(self, path, cycle):
        return cycle - self.last.get(path, -self.GAP) >= self.GAP

    def _refill(self):
        first = [(path, self.rng.randrange(len(COPIES)), self.rng.randrange(self.widths[path]))
                 for path in self.paths]
        rest = sorted({(path, copy, bit) for path in self.paths
                       for copy in range(len(COPIES))
                       for bit in range(self.widths[path])} - set(first))
        self.rng.shuffle(first)
        self.rng.shuffle(rest)
        self.order = first + rest
        self.taken = set()
        self.passes += 1

    def _from_pass(self, cycle):
        if not self.order:
            self._refill()
        k = 0
        while k < len(self.order):
            entry = self.order[k]
            if entry in self.taken:
                del self.order[k]
            elif self._free(entry[0], cycle):
                del self.order[k]
                return entry
            else:
                k += 1
        return None

    def _next_untried(self, path):
        """the next copy bit of the instance that has not been upset, or None"""
        waiting = self.untried[path]
        while waiting:
            copy, bit = waiting[-1]
            if (path, copy, bit) not in self.hit:
                return copy, bit
            waiting.pop()
        return None

    def _directed(self, cycle):
        free = [p for p in self.paths if self.left[p] and self._free(p, cycle)]
        if not free:
            return None
        most = max(self.left[p] for p in free)
        path = self.rng.choice([p for p in free if self.left[p] == most])
        copy, bit = self._next_untried(path)
        self.untried[path].pop()
        return path, copy, bit

    def _for_phase(self, cycle, phases):
        for phase in phases:
            waiting = [p for p in self.port_paths
                       if p not in self.phase_hits[phase] and self._free(p, cycle)]
            if waiting:
                path = self.rng.choice(waiting)
                fresh = [(c, b) for c, b in self.untried[path] if (path, c, b) not in self.hit]
                if fresh:
                    copy, bit = self.rng.choice(fresh)
                else:
                    copy = self.rng.randrange(len(COPIES))
                    bit = self.rng.randrange(self.widths[path])
                return path, copy, bit
        return None

    def _choose(self, cycle, phases):
        if phases:
            chosen = self._for_phase(cycle, phases)
            if chosen is not None:
                return chosen, "port"
        left = len(self.hit) < self.copy_bits
        turn = len(self.log) % self.DIRECTED_EVERY == self.DIRECTED_EVERY - 1
        if left and (turn or self.passes > 1):
            chosen = self._directed(cycle)
            if chosen is not None:
                return chosen, "directed"
        return self._from_pass(cycle), "pass"

    def inject(self, cycle, phases=()):
        """flip one bit of one copy; returns (path, copy, bit, value) or None

        phases names the register port's transfers in flight.
        """
        chosen, kind = self._choose(cycle, phases)
        if chosen is None:
            return None
        path, copy, bit = chosen
        handle = self.states[path][copy]
        value = handle.value
        if not value.is_resolvable:
            # Taken again later, once the copy holds a known value
            self.unknown += 1
            if kind == "pass":
                self.order.append(chosen)
            elif kind == "directed":
                self.untried[path].insert(0, (copy, bit))
            return None
        flipped = int(value) ^ (1 << bit)
        handle.value = flipped
        self.last[path] = cycle
        self.taken.add(chosen)
        if chosen not in self.hit:
            self.hit.add(chosen)
            self.left[path] -= 1
        self.picks[kind] += 1
        self.log.append((cycle, path, copy, bit))
        self.pending = tuple(phases)
        return path, copy, bit, flipped

    def landed(self, upset):
        """after the write, the copy holds the flipped value"""
        path, copy, bit, flipped = upset
        value = self.states[path][copy].value
        if not value.is_resolvable or int(value) != flipped:
            self.missed.append(upset)
            return
        self.flipped.add((path, bit))
        self.flipped_copies.add((path, copy, bit))
        port = path in self.port_set
        for phase in self.pending:
            self.phase_upsets[phase] += 1
            if port:
                self.phase_hits[phase].add(path)
                self.phase_port_upsets[phase] += 1
        if self.all_flipped is None and len(self.flipped) == self.bits:
            self.all_flipped = (len(self.log), self.log[-1][0])
        if self.all_copies_flipped is None and len(self.flipped_copies) == self.copy_bits:
            self.all_copies_flipped = (len(self.log), self.log[-1][0])

    def unflipped(self):
        """{path: bits} of the register bits never flipped in any copy"""
        left = defaultdict(list)
        for path in self.paths:
            for bit in range(self.widths[path]):
                if (path, bit) not in self.flipped:
                    left[path].append(bit)
        return dict(left)

    def unflipped_copies(self):
        """{path: {copy: bits}} of the copy bits never flipped"""
        left = defaultdict(dict)
        for path in self.paths:
            for copy, name in enumerate(COPIES):
                bits = [bit for bit in range(self.widths[path])
                        if (path, copy, bit) not in self.flipped_copies]
                if bits:
                    left[path][name] = bits
        return dict(left)

    def phase_gaps(self, phases):
        """{path: phases} of the register port instances never upset in a phase"""
        gaps = {path: [phase for phase in phases if path not in self.phase_hits[phase]]
                for path in self.port_paths}
        return {path: missing for path, missing in gaps.items() if missing}

    def figures(self):
        instances = {path for _, path, _, _ in self.log}
        return {"instances": len(self.paths), "bits per copy": self.bits,
                "copy bits": self.copy_bits, "upsets": len(self.log),
                "passes begun": self.passes, "instances hit": len(instances),
                "register bits hit": len(self.flipped),
                "copy bits hit": len(self.flipped_copies),
                "every register bit by upset, cycle": self.all_flipped,
                "every copy bit by upset, cycle": self.all_copies_flipped,
                "picks": dict(self.picks), "unknown values": self.unknown,
                "per copy": [sum(1 for entry in self.log if entry[2] == c)
                             for c in range(len(COPIES))]}

    def port_figures(self):
        return {"instances": len(self.port_paths), "upsets by phase": dict(self.phase_upsets),
                "upsets of the port by phase": dict(self.phase_port_upsets),
                "port instances by phase": {phase: len(paths)
                                            for phase, paths in self.phase_hits.items()}}
