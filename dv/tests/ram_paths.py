# ============================================================================
# ram_paths.py : RAM instances and stored-bit upsets
# ============================================================================

import random

from cocotb.handle import HierarchyArrayObject, HierarchyObject

# ============================================================================
# RAM instances below the wrapper's u_dut
# ============================================================================
# Each path names an ino_ram_sp instance, whose storage array is <path>.mem
# and holds {check bits, data}. A [*] index stands for every element of a
# generate array, because the counts follow the build parameters.
RAM_PATHS = {
    "row accumulator": ["u_ingest.u_row_accum.g_ram[*].u_edac.u_ram"],
    "transposer":      ["u_transposer.u_bank0.u_ram",
                        "u_transposer.u_bank1.u_ram"],
    "ring":            ["u_ring.g_entry[*].u_entry_ram.u_ram"],
    "W bank":          ["u_coef.g_seg[*].u_seg.g_bank[*].u_w_ram.u_ram"],
    "mu bank":         ["u_coef.g_seg[*].u_seg.g_bank[*].u_mu_ram.u_ram"],
    "event FIFO":      ["u_writer.u_fifo.u_edac_ram.u_ram"],
    "band map":        ["u_ingest.u_bandmap.g_copy[*].u_edac.u_ram"],
    "mask":            ["u_ingest.u_mask.g_copy[*].u_edac.u_ram"],
    "work RAM":        ["u_factor.u_work_ram.u_ram"],
}

# Memory identifiers of the ERR_m counters and the error log
MEM_ID = {
    "row accumulator": 0,
    "transposer":      1,
    "ring":            2,
    "W bank":          3,
    "mu bank":         4,
    "work RAM":        5,
    "event FIFO":      6,
    "band map":        7,
    "mask":            8,
}

RAM_LEAF = "u_ram"
RAM_ARRAY = "mem"


def resolve(root, path):
    handle = root
    for part in path.split("."):
        if "[" in part:
            name, index = part[:-1].split("[")
            handle = getattr(handle, name)[int(index)]
        else:
            handle = getattr(handle, part)
    return handle


def expand(root, pattern):
    """concrete paths of one table entry"""
    head, star, rest = pattern.partition("[*]")
    if not star:
        return [pattern]
    parent, _, name = head.rpartition(".")
    array = getattr(resolve(root, parent) if parent else root, name)
    count = len(list(array))
    paths = []
    for k in range(count):
        paths += expand(root, f"{head}[{k}]{rest}")
    return paths


def discover(root, prefix=""):
    """paths of every RAM storage below root, by walking the hierarchy"""
    found = []
    for child in root:
        if not isinstance(child, (HierarchyObject, HierarchyArrayObject)):
            continue
        name = child._name
        path = f"{prefix}.{name}" if prefix else name
        if isinstance(child, HierarchyArrayObject):
            for k, element in enumerate(child):
                found += discover(element, f"{path}[{k}]")
            continue
        if name == RAM_LEAF and hasattr(child, RAM_ARRAY):
            found.append(path)
        else:
            found += discover(child, path)
    return found


def ram_table(dut):
    """{kind: [path, ...]} for the build under test"""
    top = dut.u_dut
    table = {}
    for kind, patterns in RAM_PATHS.items():
        table[kind] = [p for pattern in patterns for p in expand(top, pattern)]
    return top, table


def storage(top, path):
    return getattr(resolve(top, path), RAM_ARRAY)


def ram_words(top, path):
    return len(storage(top, path))


def ram_width(top, path):
    return len(storage(top, path)[0])


def read_word(top, path, addr):
    word = storage(top, path)[addr]
    if not word.value.is_resolvable:
        return None
    return int(word.value)


def flip_bits(top, path, addr, bits):
    """invert the given stored bits of one word ({check bits, data})"""
    word = storage(top, path)[addr]
    if not word.value.is_resolvable:
        return None
    value = int(word.value)
    for bit in bits:
        value ^= 1 << bit
    word.value = value
    return value


# ============================================================================
# Upset injection
# ============================================================================
class UpsetInjector:
    """single-bit upsets over every memory kind in turn, never two in one word"""

    def __init__(self, dut, seed=1, kinds=None):
        self.top, self.table = ram_table(dut)
        self.kinds = [k for k in (kinds or self.table) if self.table[k]]
        self.rng = random.Random(seed)
        self.turn = 0
        self.hit = set()
        self.log = []

    @property
    def paths(self):
        return {p: p for kind in self.kinds for p in self.table[kind]}

    def inject(self, kind=None):
        if kind is None:
            kind = self.kinds[self.turn % len(self.kinds)]
            self.turn += 1
        path = self.rng.choice(self.table[kind])
        array = storage(self.top, path)
        words = len(array)
        width = len(array[0])
        for _ in range(32):
            addr = self.rng.randrange(words)
            if (path, addr) not in self.hit and array[addr].value.is_resolvable:
                break
        else:
            return None
        bit = self.rng.randrange(width)
        self.hit.add((path, addr))
        if flip_bits(self.top, path, addr, [bit]) is None:
            return None
        self.log.append((kind, path, addr, bit))
        return kind, path, addr, bit

    def per_kind(self):
        counts = {kind: 0 for kind in self.kinds}
        for kind, *_ in self.log:
            counts[kind] += 1
        return counts
