"""Cycle model of the shared TLB: contents, stage 0 arbitration, installs and fence scans."""

from dataclasses import dataclass, replace

NUM_PORTS = 4
NUM_HARTS = 2
VPN_WIDTH = 27
ASID_WIDTH = 16
PPN_WIDTH = 44
PERM_WIDTH = 5

PAGE_4K, PAGE_64K, PAGE_2M, PAGE_1G = 0, 1, 2, 3
SIZE_NAMES = {PAGE_4K: "4K", PAGE_64K: "64K", PAGE_2M: "2M", PAGE_1G: "1G"}

# Low VPN bits ignored by an entry of each size
IGNORED_BITS = {PAGE_4K: 0, PAGE_64K: 4, PAGE_2M: 9, PAGE_1G: 18}

INSTALL_AGE_LIMIT = 8
SCAN_AGE_LIMIT = 1


def vpn_mask(size):
    full = (1 << VPN_WIDTH) - 1
    return full & ~((1 << IGNORED_BITS[size]) - 1)


@dataclass(frozen=True)
class Leaf:
    vpn: int
    asid: int
    is_global: int
    size: int
    ppn: int
    perm: int  # d u x w r, d in bit 4

    def pack(self):
        value = self.vpn
        value = (value << ASID_WIDTH) | self.asid
        value = (value << 1) | self.is_global
        value = (value << 2) | self.size
        value = (value << PPN_WIDTH) | self.ppn
        value = (value << PERM_WIDTH) | self.perm
        return value

    @staticmethod
    def unpack(value):
        perm = value & ((1 << PERM_WIDTH) - 1)
        value >>= PERM_WIDTH
        ppn = value & ((1 << PPN_WIDTH) - 1)
        value >>= PPN_WIDTH
        size = value & 3
        value >>= 2
        is_global = value & 1
        value >>= 1
        asid = value & ((1 << ASID_WIDTH) - 1)
        value >>= ASID_WIDTH
        return Leaf(value, asid, is_global, size, ppn, perm)

    def covers(self, vpn):
        return ((self.vpn ^ vpn) & vpn_mask(self.size)) == 0

    def applies(self, asid):
        return bool(self.is_global) or self.asid == asid

    def hits(self, vpn, asid):
        return self.covers(vpn) and self.applies(asid)

    def overlaps(self, other):
        larger = max(self.size, other.size)
        same_range = ((self.vpn ^ other.vpn) & vpn_mask(larger)) == 0
        return same_range and (self.is_global or other.is_global or self.asid == other.asid)

    def identical(self, other):
        same_asid = (self.is_global and other.is_global) or self.asid == other.asid
        return (self.size == other.size and self.covers(other.vpn) and same_asid
                and self.is_global == other.is_global and self.ppn == other.ppn
                and self.perm == other.perm)


@dataclass(frozen=True)
class Fence:
    use_vaddr: int
    use_asid: int
    vpn: int = 0
    asid: int = 0

    @property
    def is_global_form(self):
        return not self.use_vaddr and not self.use_asid

    @property
    def asid_only(self):
        return self.use_asid and not self.use_vaddr

    def covers(self, leaf):
        vaddr_match = not self.use_vaddr or leaf.covers(self.vpn)
        asid_match = not self.use_asid or (not leaf.is_global and leaf.asid == self.asid)
        return vaddr_match and asid_match


class TreePlru:
    """Tree pseudo-LRU over a power-of-two number of ways. Node n has children 2n+1 and
    2n+2; a node bit of 0 points the victim at the lower half."""

    def __init__(self, ways):
        self.levels = ways.bit_length() - 1
        self.bits = [0] * (ways - 1)

    def touch(self, way):
        node = 0
        for level in range(self.levels):
            direction = (way >> (self.levels - 1 - level)) & 1
            self.bits[node] = 1 - direction
            node = 2 * node + 1 + direction

    def victim(self):
        node = 0
        way = 0
        for _ in range(self.levels):
            direction = self.bits[node]
            way = (way << 1) | direction
            node = 2 * node + 1 + direction
        return way

    def clear(self):
        self.bits = [0] * len(self.bits)


class TlbSet:
    def __init__(self, ways):
        self.data = [None] * ways  # (leaf, harts); SRAM contents survive invalidation
        self.valid = [False] * ways
        self.plru = TreePlru(ways)
        self.superpage = False

    def refresh_superpage(self):
        self.superpage = any(
            self.valid[way] and self.data[way][0].size != PAGE_4K for way in range(len(self.valid)))


@dataclass
class FenceState:
    active: bool = False
    fence: Fence = None
    pending: set = None


@dataclass
class Inputs:
    req_valid: list
    req_vpn: list
    req_asid: list
    install_valid: list
    install_leaf: list
    install_harts: list
    accept: list
    fences: list  # Fence per hart, read when accepted
    clear_all: bool = False


@dataclass
class Outputs:
    req_grant: int
    rsp_valid: bool
    rsp_port: int
    rsp_hit: bool
    rsp_leaf: Leaf
    install_ready: list
    stlb_done: list
    busy: bool
    sram_enable: bool


def round_robin(requests, pointer):
    count = len(requests)
    for offset in range(count):
        candidate = (pointer + offset) % count
        if requests[candidate]:
            return candidate
    return None


class StlbModel:
    def __init__(self, sets, ways, walkers):
        self.num_sets = sets
        self.num_ways = ways
        self.walkers = walkers
        self.sets = [TlbSet(ways) for _ in range(sets)]
        self.install_age = [0] * walkers  # cycles on offer without a grant
        self.granted_install = [None] * walkers  # (leaf, harts) seen at the grant
        self.fence_state = [FenceState(pending=set()) for _ in range(NUM_HARTS)]
        self.lookup_pointer = 0
        self.install_pointer = 0
        self.scan_pointer = 0
        self.scan_age = 0
        self.stage1 = None
        self.done = [False] * NUM_HARTS
        self.decision = None
        self.installs_written = []  # (leaf, harts, set) in order, for directed checks

    # STATE QUERIES
    def index(self, vpn):
        return vpn % self.num_sets

    def valid_entries(self, set_index):
        tlb_set = self.sets[set_index]
        return [tlb_set.data[way] for way in range(self.num_ways) if tlb_set.valid[way]]

    def busy(self):
        return any(s.active for s in self.fence_state)

    def fenced(self, leaf):
        return any(state.active and state.fence.covers(leaf) for state in self.fence_state)

    def lookup_result(self, port, vpn, asid):
        hart = port // 2
        tlb_set = self.sets[self.index(vpn)]
        found = []
        for way in range(self.num_ways):
            if not tlb_set.valid[way]:
                continue
            leaf, harts = tlb_set.data[way]
            if leaf.hits(vpn, asid) and (harts >> hart) & 1 and not self.fenced(leaf):
                found.append(way)
        assert len(found) <= 1, f"model multi-hit in set {self.index(vpn)}"
        return found[0] if found else None

    # COMBINATIONAL OUTPUTS
    def evaluate(self, inputs):
        accept_any = any(inputs.accept)
        global_clear = any(
            inputs.accept[hart] and inputs.fences[hart].is_global_form for hart in range(NUM_HARTS))

        rsp_valid = rsp_hit = False
        rsp_port = 0
        rsp_leaf = None
        hit_way = None
        if self.stage1 is not None and self.stage1[0] == "lookup":
            _, port, vpn, asid = self.stage1
            rsp_valid = True
            rsp_port = port
            hit_way = self.lookup_result(port, vpn, asid)
            if hit_way is not None:
                rsp_hit = True
                rsp_leaf = self.sets[self.index(vpn)].data[hit_way][0]

        # The walker holds its install on offer until the cycle it is written, and that write is
        # the ready. A fence accepted in that cycle cancels the write.
        stage1_install = self.stage1 is not None and self.stage1[0] == "install"
        stage1_write = stage1_install and not accept_any
        install_ready = [stage1_write and self.stage1[1] == walker
                         for walker in range(self.walkers)]
        if stage1_write:
            walker = self.stage1[1]
            offered = (inputs.install_leaf[walker], inputs.install_harts[walker])
            assert inputs.install_valid[walker], f"walker {walker} dropped its install"
            assert offered == self.granted_install[walker], (
                f"walker {walker} changed its install between grant and write")

        # Stage 0 arbitration
        sram_free = not stage1_install
        pending_union = set()
        for state in self.fence_state:
            pending_union |= state.pending
        scan_set = None
        if pending_union:
            upper = [s for s in pending_union if s >= self.scan_pointer]
            scan_set = min(upper) if upper else min(pending_union)
        scan_urgent = (any(s.active and s.fence.asid_only for s in self.fence_state)
                       or self.scan_age >= SCAN_AGE_LIMIT)
        urgent = [inputs.install_valid[walker] and self.install_age[walker] >= INSTALL_AGE_LIMIT
                  for walker in range(self.walkers)]
        if accept_any:
            candidates = [False] * self.walkers
        elif any(urgent):
            candidates = urgent
        else:
            candidates = list(inputs.install_valid)
        install_urgent = not accept_any and any(urgent)
        install_walker = round_robin(candidates, self.install_pointer)
        lookup_port = round_robin(inputs.req_valid, self.lookup_pointer)

        grant = None
        if sram_free:
            if scan_set is not None and scan_urgent:
                grant = "scan"
            elif install_urgent:
                grant = "install"
            elif lookup_port is not None:
                grant = "lookup"
            elif scan_set is not None:
                grant = "scan"
            elif install_walker is not None:
                grant = "install"

        self.decision = dict(grant=grant, scan_set=scan_set, install_walker=install_walker,
                             lookup_port=lookup_port, accept_any=accept_any,
                             global_clear=global_clear, hit_way=hit_way,
                             stage1_write=stage1_write, install_ready=install_ready)
        self.inputs = inputs
        return Outputs(
            req_grant=(1 << lookup_port) if grant == "lookup" else 0,
            rsp_valid=rsp_valid, rsp_port=rsp_port, rsp_hit=rsp_hit, rsp_leaf=rsp_leaf,
            install_ready=install_ready, stlb_done=list(self.done),
            busy=self.busy(),
            sram_enable=grant is not None or stage1_write)

    # CLOCK EDGE
    def advance(self):
        inputs = self.inputs
        decision = self.decision
        accept_any = decision["accept_any"]
        global_clear = decision["global_clear"]

        # Stage 1 effects
        stage1 = self.stage1
        if stage1 is not None:
            kind = stage1[0]
            if kind == "lookup" and decision["hit_way"] is not None:
                self.sets[self.index(stage1[2])].plru.touch(decision["hit_way"])
            elif kind == "scan":
                _, set_index, harts = stage1
                tlb_set = self.sets[set_index]
                for way in range(self.num_ways):
                    if not tlb_set.valid[way]:
                        continue
                    leaf = tlb_set.data[way][0]
                    for hart in harts:
                        if self.fence_state[hart].fence.covers(leaf):
                            tlb_set.valid[way] = False
                tlb_set.refresh_superpage()
            elif kind == "install" and not accept_any:
                _, walker = stage1
                self.write_install(inputs.install_leaf[walker], inputs.install_harts[walker])

        if inputs.clear_all:
            for tlb_set in self.sets:
                tlb_set.valid = [False] * self.num_ways
                tlb_set.plru.clear()
                tlb_set.superpage = False
        elif global_clear:
            for tlb_set in self.sets:
                tlb_set.valid = [False] * self.num_ways
                tlb_set.superpage = False

        # Fence bookkeeping; pending sets are taken from the flags before this edge
        grant = decision["grant"]
        scan_set = decision["scan_set"]
        next_done = [False] * NUM_HARTS
        scan_harts = [h for h in range(NUM_HARTS)
                      if grant == "scan" and scan_set in self.fence_state[h].pending]
        for hart, state in enumerate(self.fence_state):
            finish = state.active and (not state.pending or global_clear)
            next_done[hart] = finish or (inputs.accept[hart] and global_clear)
            if global_clear:
                state.active = False
                state.pending = set()
            elif inputs.accept[hart]:
                assert not state.active, "fence accepted for a hart with one running"
                fence = inputs.fences[hart]
                state.active = True
                state.fence = fence
                if fence.use_vaddr:
                    state.pending = {s for s in range(self.num_sets) if self.flags_before[s]}
                    state.pending.add(self.index(fence.vpn))
                else:
                    state.pending = set(range(self.num_sets))
            else:
                if finish:
                    state.active = False
                if grant == "scan":
                    state.pending.discard(scan_set)
        self.done = next_done

        # Install ages
        for walker in range(self.walkers):
            granted = grant == "install" and decision["install_walker"] == walker
            if not inputs.install_valid[walker] or granted:
                self.install_age[walker] = 0
            elif self.install_age[walker] < INSTALL_AGE_LIMIT:
                self.install_age[walker] += 1
            if granted:
                self.granted_install[walker] = (inputs.install_leaf[walker],
                                                inputs.install_harts[walker])

        # Stage 0 to stage 1
        if grant == "lookup":
            port = decision["lookup_port"]
            self.stage1 = ("lookup", port, inputs.req_vpn[port], inputs.req_asid[port])
            self.lookup_pointer = (port + 1) % NUM_PORTS
        elif grant == "scan":
            self.stage1 = ("scan", scan_set, scan_harts)
            self.scan_pointer = (scan_set + 1) % self.num_sets
        elif grant == "install":
            walker = decision["install_walker"]
            self.stage1 = ("install", walker)
            self.install_pointer = (walker + 1) % self.walkers
        else:
            self.stage1 = None

        if grant == "scan" or not self.pending_before:
            self.scan_age = 0
        elif self.scan_age < SCAN_AGE_LIMIT:
            self.scan_age += 1

    def snapshot_flags(self):
        """Record the superpage flags and scan demand as they stand before the edge."""
        self.flags_before = [tlb_set.superpage for tlb_set in self.sets]
        self.pending_before = any(state.pending for state in self.fence_state)

    def step(self, inputs):
        outputs = self.evaluate(inputs)
        self.snapshot_flags()
        self.advance()
        return outputs

    def write_install(self, leaf, harts):
        set_index = self.index(leaf.vpn)
        tlb_set = self.sets[set_index]
        valid_ways = [way for way in range(self.num_ways) if tlb_set.valid[way]]
        identical = [w for w in valid_ways if tlb_set.data[w][0].identical(leaf)]
        overlapping = [w for w in valid_ways if tlb_set.data[w][0].overlaps(leaf)]
        invalid = [w for w in range(self.num_ways) if not tlb_set.valid[w]]
        if identical:
            target = identical[0]
            harts |= tlb_set.data[target][1]
        elif overlapping:
            target = overlapping[0]
        elif invalid:
            target = invalid[0]
        else:
            target = tlb_set.plru.victim()
        for way in overlapping:
            tlb_set.valid[way] = False
        tlb_set.valid[target] = True
        tlb_set.data[target] = (leaf, harts)
        tlb_set.plru.touch(target)
        tlb_set.refresh_superpage()
        self.installs_written.append((leaf, harts, set_index))


def leaf_with(leaf, **changes):
    return replace(leaf, **changes)
