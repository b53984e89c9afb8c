"""Walker tests: walks in every mode pair and page size, faults, read errors, staleness, throughput."""

from dataclasses import replace

import cocotb
from cocotb.triggers import FallingEdge

from model import Access, FaultKind, GMode, PageSize, S1Mode
from model.constants import PTE_A, PTE_D, PTE_G, PTE_N, PTE_R, PTE_U, PTE_V, PTE_W, PTE_X
from model.units import answer_kind, inval_covers_context
from ptw_env import GStage, PtwEnv, S1Stage, make_pte, pte_ppn, size_pages

MODE_NAMES = {(S1Mode.BARE, GMode.BARE): "Bare/Bare", (S1Mode.SV39, GMode.BARE): "Sv39/Bare",
              (S1Mode.SV48, GMode.BARE): "Sv48/Bare", (S1Mode.BARE, GMode.SV39X4): "Bare/Sv39x4",
              (S1Mode.SV39, GMode.SV39X4): "Sv39/Sv39x4", (S1Mode.SV48, GMode.SV39X4): "Sv48/Sv39x4",
              (S1Mode.BARE, GMode.SV48X4): "Bare/Sv48x4", (S1Mode.SV39, GMode.SV48X4): "Sv39/Sv48x4",
              (S1Mode.SV48, GMode.SV48X4): "Sv48/Sv48x4"}
ALL_MODES = list(MODE_NAMES)
LEAF_RIGHTS = [PTE_R, PTE_R | PTE_W, PTE_R | PTE_X, PTE_R | PTE_W | PTE_X, PTE_X]
DATA_HOST_FIRST = 1 << 20
DATA_GUEST_FIRST = 1 << 20


class Space:
    """One address space: stage-1 and G-stage tables for one context."""

    def __init__(self, env, s1_mode, g_mode, asid, vmid, **ctx_fields):
        self.env = env
        self.rng = env.rng
        self.s1_mode = s1_mode
        self.g_mode = g_mode
        self.gstage = GStage(env.memory, env.ownership, g_mode) if g_mode != GMode.BARE else None
        self.s1 = None
        if s1_mode != S1Mode.BARE:
            self.s1 = S1Stage(env.memory, env.ownership, s1_mode, env.ownership.enclave, self.gstage)
        virt = int(g_mode != GMode.BARE)
        self.ctx = env.context(virt=virt, s1_mode=s1_mode, g_mode=g_mode, asid=asid,
                               vmid=vmid if virt else 0,
                               s1_root=self.s1.root if self.s1 else 0,
                               g_root=self.gstage.root if self.gstage else 0, **ctx_fields)

    def vpn_bits(self):
        return {S1Mode.SV39: 27, S1Mode.SV48: 36}[self.s1_mode]

    def gppn_bits(self):
        return {GMode.BARE: 28, GMode.SV39X4: 29, GMode.SV48X4: 38}[self.g_mode]

    def random_vpn(self, size):
        bits = self.vpn_bits()
        vpn = self.rng.randrange(0, 1 << bits) & ~(size_pages(size) - 1)
        if vpn >> (bits - 1):
            vpn |= ((1 << 38) - 1) ^ ((1 << bits) - 1)
        return vpn

    def random_target(self, size, first):
        bits = self.gppn_bits()
        pages = size_pages(size)
        low = (first + pages - 1) // pages * pages
        high = 1 << bits
        if low + pages > high:
            low = 0
        return self.rng.randrange(low, high - pages + 1) // pages * pages if high > pages else 0

    def leaf_flags(self):
        flags = PTE_V | PTE_A | self.rng.choice(LEAF_RIGHTS)
        if self.rng.random() < 0.5:
            flags |= PTE_U
        if self.rng.random() < 0.3:
            flags |= PTE_G
        if self.rng.random() < 0.7:
            flags |= PTE_D
        return flags

    def map_guest(self, gppn, size=None):
        """Map the final guest page through the G-stage with a random leaf size."""
        if self.gstage is None:
            return
        sizes = [PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M, PageSize.SIZE_1G] + ([PageSize.SIZE_512G] if self.g_mode == GMode.SV48X4 else [])
        size = self.rng.choice(sizes) if size is None else size
        host = self.random_target_host(size)
        flags = PTE_V | PTE_A | PTE_U | self.rng.choice([PTE_R, PTE_R | PTE_W, PTE_R | PTE_X,
                                                         PTE_R | PTE_W | PTE_X])
        if self.rng.random() < 0.7:
            flags |= PTE_D
        self.gstage.map(gppn, host, size, flags=flags, pbmt=self.rng.choice([0, 0, 1, 2]))

    def random_target_host(self, size):
        pages = size_pages(size)
        low = (DATA_HOST_FIRST + pages - 1) // pages * pages
        high = 1 << 28
        if low + pages > high:
            low = 0
        return self.rng.randrange(low, high - pages + 1) // pages * pages

    def add_leaf(self, size, requests=3):
        """Map one stage-1 leaf of this size and return request page numbers inside it."""
        if self.s1 is None:
            base = self.random_target(max(size, PageSize.SIZE_4K), DATA_GUEST_FIRST)
            vpns = [base + self.rng.randrange(size_pages(size)) for _ in range(requests)]
            for vpn in vpns:
                self.map_guest(vpn)
            return vpns
        for _ in range(20):
            vpn = self.random_vpn(size)
            first = DATA_GUEST_FIRST if self.gstage else DATA_HOST_FIRST
            target = self.random_target(size, first)
            if self.s1.map(vpn, target, size, flags=self.leaf_flags(),
                           pbmt=self.rng.choice([0, 0, 1, 2])) is not None:
                break
        else:
            return []
        vpns = []
        for _ in range(requests):
            offset = self.rng.randrange(size_pages(size))
            vpns.append(vpn + offset)
            self.map_guest(target + offset)
        return vpns

    def s1_sizes(self):
        sizes = [PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M, PageSize.SIZE_1G]
        return sizes + [PageSize.SIZE_512G] if self.s1_mode == S1Mode.SV48 else sizes


def leaf_sizes_seen(env):
    return {(result["entry"]["s1_size"], result["entry"]["size"])
            for _, _, _, result, _ in env.responses if result["status"] == FaultKind.NONE}


async def run_walks(env, walks):
    for ctx, vpn in walks:
        env.submit(ctx, vpn)
    await env.drain()
    env.check_errors()


@cocotb.test()
async def test_stage1_g_bare(dut):
    """Sv39 and Sv48 over a bare G-stage, every page size, and unmapped pages."""
    env = PtwEnv(dut, seed=11)
    await env.start()
    for number, s1_mode in enumerate((S1Mode.SV39, S1Mode.SV48)):
        space = Space(env, s1_mode, GMode.BARE, asid=0x100 + number, vmid=0)
        walks = []
        for size in space.s1_sizes():
            for _ in range(3):
                walks += [(space.ctx, vpn) for vpn in space.add_leaf(size)]
        walks += [(space.ctx, space.random_vpn(PageSize.SIZE_4K)) for _ in range(6)]
        env.rng.shuffle(walks)
        await run_walks(env, walks)
        seen = {s1 for s1, _ in leaf_sizes_seen(env)}
        assert set(space.s1_sizes()) <= seen, f"stage-1 sizes seen: {sorted(seen)}"
    dut._log.info(f"results: {env.summary()}")


@cocotb.test()
async def test_all_mode_pairs(dut):
    """All nine stage-1 and G-stage mode pairs, every stage-1 and G-stage page size."""
    env = PtwEnv(dut, seed=12)
    await env.start()
    for number, (s1_mode, g_mode) in enumerate(ALL_MODES):
        space = Space(env, s1_mode, g_mode, asid=0x200 + number, vmid=0x20 + number)
        walks = []
        sizes = space.s1_sizes() if s1_mode != S1Mode.BARE else [PageSize.SIZE_4K] * 4
        for size in sizes:
            for _ in range(2):
                walks += [(space.ctx, vpn) for vpn in space.add_leaf(size)]
        env.rng.shuffle(walks)
        first = len(env.responses)
        await run_walks(env, walks)
        leaves = [result for _, _, _, result, _ in env.responses[first:] if result["status"] == FaultKind.NONE]
        dut._log.info(f"{MODE_NAMES[(s1_mode, g_mode)]}: {len(walks)} walks, {len(leaves)} leaves")
        assert len(leaves) >= len(walks) // 2, "too few walks reached a leaf"
    dut._log.info(f"results: {env.summary()}")
    installed = {size for _, size in leaf_sizes_seen(env)}
    assert {PageSize.SIZE_4K, PageSize.SIZE_64K, PageSize.SIZE_2M, PageSize.SIZE_1G, PageSize.SIZE_512G} <= installed, f"sizes {installed}"


@cocotb.test()
async def test_walk_throughput(dut):
    """Independent misses with non-leaf levels and the leaf's G-stage translation cached."""
    env = PtwEnv(dut, seed=13)
    env.read_latency = 40
    env.own_latency = 40
    await env.start()
    walks_per_mode = 96
    figures = {}
    for number, (s1_mode, g_mode) in enumerate(((S1Mode.SV39, GMode.BARE), (S1Mode.SV48, GMode.BARE),
                                                (S1Mode.SV39, GMode.SV39X4), (S1Mode.SV48, GMode.SV48X4))):
        space = Space(env, s1_mode, g_mode, asid=0x300 + number, vmid=0x30 + number)
        base = space.random_vpn(PageSize.SIZE_2M)
        target = space.random_target(PageSize.SIZE_1G, DATA_GUEST_FIRST if space.gstage else DATA_HOST_FIRST)
        for page in range(walks_per_mode + 1):
            space.s1.map(base + page, target + page, PageSize.SIZE_4K, flags=PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
        space.map_guest(target, PageSize.SIZE_1G)

        # Warm the walk caches with one walk
        await run_walks(env, [(space.ctx, base)])
        reads, checks = env.reads, env.checks
        first = len(env.responses)
        await run_walks(env, [(space.ctx, base + 1 + page) for page in range(walks_per_mode)])
        cycles = [cycle for cycle, _, _, _, _ in env.responses[first:]]
        statuses = {result["status"] for _, _, _, result, _ in env.responses[first:]}
        assert statuses == {FaultKind.NONE}, f"throughput walks ended in {statuses}"
        assert env.reads - reads == walks_per_mode, \
            f"{env.reads - reads} PTE reads for {walks_per_mode} walks: the walk caches missed"
        assert env.checks - checks == walks_per_mode, \
            f"{env.checks - checks} ownership checks for {walks_per_mode} walks"
        interval = (cycles[-1] - cycles[0]) / (len(cycles) - 1)
        figures[MODE_NAMES[(s1_mode, g_mode)]] = interval
        dut._log.info(f"{MODE_NAMES[(s1_mode, g_mode)]}: one completion every {interval:.2f} cycles "
                      f"with 40-cycle reads and checks")
    for name, interval in figures.items():
        assert interval <= 16.0, f"{name}: one completion every {interval:.2f} cycles, target 16"


class FaultCase:
    """One mapped page whose PTEs a fault case then changes."""

    def __init__(self, env, s1_mode, g_mode, number, **ctx_fields):
        self.env = env
        self.memory = env.memory
        self.space = Space(env, s1_mode, g_mode, asid=0x400 + number, vmid=0x400 + number, **ctx_fields)
        self.ctx = self.space.ctx
        if s1_mode == S1Mode.BARE:
            self.vpn = self.space.random_target(PageSize.SIZE_4K, DATA_GUEST_FIRST)
            self.target = self.vpn
        else:
            self.vpn = self.space.random_vpn(PageSize.SIZE_4K)
            self.target = self.space.random_target(PageSize.SIZE_4K, DATA_GUEST_FIRST if self.space.gstage
                                                   else DATA_HOST_FIRST)
            assert self.space.s1.map(self.vpn, self.target, PageSize.SIZE_4K) is not None
        if self.space.gstage:
            self.space.map_guest(self.target, PageSize.SIZE_4K)

    def s1_addr(self, level):
        return {step[0]: step[1] for step in self.space.s1.path(self.vpn)}[level]

    def s1_table_guest(self, level):
        return {step[0]: step[2] for step in self.space.s1.path(self.vpn)}[level]

    def g_addr(self, gppn, level):
        return dict(self.space.gstage.path(gppn))[level]

    def set_ctx(self, **fields):
        self.ctx = replace(self.ctx, **fields)

    def update(self, addr, set_bits=0, clear_bits=0):
        self.memory.write(addr, (self.memory.get(addr) | set_bits) & ~clear_bits)

    def set_ppn(self, addr, ppn):
        pte = self.memory.get(addr)
        self.memory.write(addr, (pte & ~(((1 << 44) - 1) << 10)) | (ppn << 10))


def s1_cases():
    """Stage-1 faults over a bare G-stage: (name, mode, change, intended status)."""
    leaf = 0
    return [
        ("leaf invalid", S1Mode.SV39, lambda c: c.update(c.s1_addr(leaf), clear_bits=PTE_V), FaultKind.PAGE),
        ("W without R", S1Mode.SV39, lambda c: c.update(c.s1_addr(leaf), clear_bits=PTE_R | PTE_X),
         FaultKind.PAGE),
        ("reserved bit 54", S1Mode.SV39, lambda c: c.update(c.s1_addr(leaf), set_bits=1 << 54), FaultKind.PAGE),
        ("reserved bit 60", S1Mode.SV48, lambda c: c.update(c.s1_addr(2), set_bits=1 << 60), FaultKind.PAGE),
        ("PBMT with PBMTE clear", S1Mode.SV39, lambda c: (c.update(c.s1_addr(leaf), set_bits=1 << 61),
                                                      c.set_ctx(pbmte_s1=0)), FaultKind.PAGE),
        ("PBMT 3", S1Mode.SV39, lambda c: c.update(c.s1_addr(leaf), set_bits=3 << 61), FaultKind.PAGE),
        ("PBMT on non-leaf", S1Mode.SV39, lambda c: c.update(c.s1_addr(1), set_bits=1 << 61), FaultKind.PAGE),
        ("N on non-leaf", S1Mode.SV39, lambda c: c.update(c.s1_addr(2), set_bits=PTE_N), FaultKind.PAGE),
        ("N with ppn 0100", S1Mode.SV39, lambda c: (c.set_ppn(c.s1_addr(leaf), (c.target & ~0xF) | 0x4),
                                                c.update(c.s1_addr(leaf), set_bits=PTE_N)), FaultKind.PAGE),
        ("N on 2 MiB leaf", S1Mode.SV39, lambda c: (c.memory.write(c.s1_addr(1), make_pte(
            (c.target & ~0x1FF) | 0x8, PTE_V | PTE_R | PTE_A | PTE_D, napot=True))), FaultKind.PAGE),
        ("misaligned 2 MiB", S1Mode.SV39, lambda c: c.memory.write(c.s1_addr(1), make_pte(
            (c.target & ~0x1FF) | 0x1, PTE_V | PTE_R | PTE_A)), FaultKind.PAGE),
        ("misaligned 1 GiB", S1Mode.SV48, lambda c: c.memory.write(c.s1_addr(2), make_pte(
            (c.target & ~0x3FFFF) | 0x200, PTE_V | PTE_R | PTE_A)), FaultKind.PAGE),
        ("misaligned 512 GiB", S1Mode.SV48, lambda c: c.memory.write(c.s1_addr(3), make_pte(
            0x100, PTE_V | PTE_X | PTE_A)), FaultKind.PAGE),
        ("A clear", S1Mode.SV39, lambda c: c.update(c.s1_addr(leaf), clear_bits=PTE_A), FaultKind.PAGE),
        ("non-leaf A", S1Mode.SV39, lambda c: c.update(c.s1_addr(1), set_bits=PTE_A), FaultKind.PAGE),
        ("non-leaf D", S1Mode.SV48, lambda c: c.update(c.s1_addr(3), set_bits=PTE_D), FaultKind.PAGE),
        ("non-leaf U", S1Mode.SV39, lambda c: c.update(c.s1_addr(2), set_bits=PTE_U), FaultKind.PAGE),
        ("pointer at level 0", S1Mode.SV39, lambda c: c.update(c.s1_addr(leaf), clear_bits=PTE_R | PTE_W | PTE_X
                                                           | PTE_A | PTE_D | PTE_U), FaultKind.PAGE),
        ("leaf PPN beyond PA", S1Mode.SV39, lambda c: c.set_ppn(c.s1_addr(leaf), c.target | (1 << 30)),
         FaultKind.ACCESS),
        ("table PPN beyond PA", S1Mode.SV48, lambda c: c.set_ppn(c.s1_addr(2), 1 << 29), FaultKind.ACCESS),
        ("root beyond PA", S1Mode.SV39, lambda c: c.set_ctx(s1_root=c.ctx.s1_root | (1 << 35)),
         FaultKind.ACCESS),
        # Out-of-range requests are answered in the L1 miss slot and never reach a walker
        ("table page of another enclave", S1Mode.SV39, lambda c: c.env.ownership.set_page(
            c.space.s1.host_of[c.s1_table_guest(1)], c.ctx.enclave + 1), FaultKind.ACCESS),
        ("table page shared", S1Mode.SV48, lambda c: c.env.ownership.set_page(
            c.space.s1.host_of[c.s1_table_guest(3)], c.ctx.enclave + 3, state=2), FaultKind.ACCESS),
        ("table page check error", S1Mode.SV39, lambda c: c.env.ownership.errors.add(
            c.space.s1.host_of[c.s1_table_guest(0)]), FaultKind.ACCESS),
        ("leaf read error", S1Mode.SV39, lambda c: c.env.memory.set_word_error(c.s1_addr(leaf)), FaultKind.ACCESS),
        ("root read error", S1Mode.SV48, lambda c: c.env.memory.set_word_error(c.s1_addr(3)), FaultKind.ACCESS),
        ("D clear is a leaf", S1Mode.SV39, lambda c: c.update(c.s1_addr(leaf), clear_bits=PTE_D), FaultKind.NONE),
    ]


def g_cases():
    """G-stage faults: (name, stage-1 mode, G-stage mode, change, intended status, implicit)."""

    def final(c, level):
        return c.g_addr(c.target, level)

    def table(c, s1_level, level):
        return c.g_addr(c.s1_table_guest(s1_level), level)

    return [
        ("data leaf U clear", S1Mode.SV39, GMode.SV39X4, lambda c: c.update(final(c, 0), clear_bits=PTE_U),
         FaultKind.GUEST_PAGE, 0),
        ("table leaf U clear", S1Mode.SV39, GMode.SV39X4, lambda c: c.update(table(c, 1, 0), clear_bits=PTE_U),
         FaultKind.GUEST_PAGE, 1),
        ("table leaf execute-only", S1Mode.SV48, GMode.SV48X4, lambda c: c.update(
            table(c, 0, 0), clear_bits=PTE_R | PTE_W), FaultKind.GUEST_PAGE, 1),
        ("table leaf execute-only with MXR", S1Mode.SV39, GMode.SV39X4, lambda c: (c.update(
            table(c, 2, 0), clear_bits=PTE_R | PTE_W), c.set_ctx(mxr_g=1)), FaultKind.GUEST_PAGE, 1),
        ("data leaf execute-only with MXR", S1Mode.SV48, GMode.SV48X4, lambda c: (c.update(
            final(c, 0), set_bits=PTE_X, clear_bits=PTE_R | PTE_W), c.set_ctx(mxr_g=1)),
         FaultKind.NONE, 0),
        ("data page unmapped", S1Mode.SV39, GMode.SV48X4, lambda c: c.update(final(c, 0), clear_bits=PTE_V),
         FaultKind.GUEST_PAGE, 0),
        ("leaf GPA too wide", S1Mode.SV39, GMode.SV39X4, lambda c: c.set_ppn(c.s1_addr(0), c.target | (1 << 30)),
         FaultKind.GUEST_PAGE, 0),
        ("leaf GPA too wide Sv48x4", S1Mode.SV48, GMode.SV48X4, lambda c: c.set_ppn(c.s1_addr(0),
                                                                            c.target | (1 << 40)),
         FaultKind.GUEST_PAGE, 0),
        ("table GPA too wide", S1Mode.SV48, GMode.SV39X4, lambda c: c.set_ppn(c.s1_addr(2), 1 << 31),
         FaultKind.GUEST_PAGE, 1),
        ("root GPA too wide", S1Mode.SV39, GMode.SV39X4, lambda c: c.set_ctx(s1_root=1 << 33),
         FaultKind.GUEST_PAGE, 1),
        ("G table page owned by the enclave", S1Mode.SV39, GMode.SV39X4, lambda c: c.env.ownership.set_page(
            final(c, 1) >> 12, c.ctx.enclave), FaultKind.ACCESS, 0),
        ("G table page of a stage-1 table denied", S1Mode.SV39, GMode.SV48X4, lambda c: c.env.ownership.set_page(
            table(c, 0, 0) >> 12, 5), FaultKind.ACCESS, 1),
        ("G PTE read error", S1Mode.SV48, GMode.SV48X4, lambda c: c.env.memory.set_word_error(final(c, 2)),
         FaultKind.ACCESS, 0),
        ("G PTE read error for a table", S1Mode.SV39, GMode.SV39X4, lambda c: c.env.memory.set_word_error(
            table(c, 1, 1)), FaultKind.ACCESS, 1),
        ("G pointer beyond PA", S1Mode.SV39, GMode.SV39X4, lambda c: c.set_ppn(final(c, 1), 1 << 30),
         FaultKind.ACCESS, 0),
        ("G leaf beyond PA", S1Mode.SV48, GMode.SV48X4, lambda c: c.set_ppn(final(c, 0), 1 << 33),
         FaultKind.ACCESS, 0),
        ("G PBMT with PBMTE clear", S1Mode.SV39, GMode.SV39X4, lambda c: (c.update(final(c, 0), set_bits=2 << 61),
                                                                  c.set_ctx(pbmte_g=0)),
         FaultKind.GUEST_PAGE, 0),
        ("G reserved bit", S1Mode.SV39, GMode.SV48X4, lambda c: c.update(final(c, 1), set_bits=1 << 57),
         FaultKind.GUEST_PAGE, 0),
        ("G misaligned 2 MiB", S1Mode.BARE, GMode.SV39X4, lambda c: c.memory.write(final(c, 1), make_pte(
            0x200001, PTE_V | PTE_R | PTE_U | PTE_A)), FaultKind.GUEST_PAGE, 0),
        ("G A clear", S1Mode.SV48, GMode.SV39X4, lambda c: c.update(final(c, 0), clear_bits=PTE_A),
         FaultKind.GUEST_PAGE, 0),
        ("G non-leaf U", S1Mode.SV39, GMode.SV39X4, lambda c: c.update(table(c, 2, 2), set_bits=PTE_U),
         FaultKind.GUEST_PAGE, 1),
        ("G N with bad ppn", S1Mode.BARE, GMode.SV48X4, lambda c: (
            c.set_ppn(final(c, 0), (pte_ppn(c.memory.get(final(c, 0))) & ~0xF) | 0x4),
            c.update(final(c, 0), set_bits=PTE_N)), FaultKind.GUEST_PAGE, 0),
        ("hgatp root beyond PA", S1Mode.SV39, GMode.SV39X4, lambda c: c.set_ctx(g_root=1 << 30),
         FaultKind.ACCESS, 1),
        # Out-of-range requests are answered in the L1 miss slot and never reach a walker
    ]


@cocotb.test()
async def test_faults(dut):
    """Every fault cause of both stages, each checked against the model and its intended status."""
    env = PtwEnv(dut, seed=14)
    await env.start()
    cases = [(name, s1_mode, GMode.BARE, change, status, 0) for name, s1_mode, change, status in s1_cases()]
    cases += g_cases()
    problems = []
    for number, (name, s1_mode, g_mode, change, status, implicit) in enumerate(cases):
        case = FaultCase(env, s1_mode, g_mode, number)
        change(case)
        expected = env.expected(case.ctx, case.vpn)
        if expected.status != status or (status != FaultKind.NONE and expected.implicit != implicit):
            problems.append(f"{name}: the model gives status {expected.status} implicit "
                            f"{expected.implicit}, the case intends {status} {implicit}")
        first = len(env.responses)
        await run_walks(env, [(case.ctx, case.vpn)])
        result = env.responses[first][3]
        dut._log.info(f"{name} ({MODE_NAMES[(s1_mode, g_mode)]}): status {result['status']} level "
                      f"{result['level']} implicit {result['implicit']} gpa {result['gpa']:#x}")
    assert not problems, "; ".join(problems)


def leaf_order_cases():
    """Faults found after a leaf: (name, stage-1 mode, G-stage mode, change, walk status, stage-1
    leaf reached, G-stage leaf reached, entry fields, store answer, load answer)."""

    def final(c, level):
        return c.g_addr(c.target, level)

    def read_only(c):
        c.update(c.s1_addr(0), clear_bits=PTE_W | PTE_X | PTE_U)

    def supervisor(c):
        c.update(c.s1_addr(0), clear_bits=PTE_U)

    return [
        ("read-only page, GPA unmapped", S1Mode.SV39, GMode.SV39X4,
         lambda c: (read_only(c), c.update(final(c, 0), clear_bits=PTE_V)),
         FaultKind.GUEST_PAGE, 1, 0, dict(s1_read=1, s1_write=0), FaultKind.PAGE, FaultKind.GUEST_PAGE),
        ("read-only page, GPA too wide", S1Mode.SV48, GMode.SV48X4,
         lambda c: (read_only(c), c.set_ppn(c.s1_addr(0), c.target | (1 << 40))),
         FaultKind.GUEST_PAGE, 1, 0, dict(s1_read=1, s1_write=0), FaultKind.PAGE, FaultKind.GUEST_PAGE),
        ("read-only page, PA too wide", S1Mode.SV39, GMode.BARE,
         lambda c: (read_only(c), c.set_ppn(c.s1_addr(0), c.target | (1 << 30))),
         FaultKind.ACCESS, 1, 1, dict(s1_read=1, s1_write=0), FaultKind.PAGE, FaultKind.ACCESS),
        ("read-only page, G leaf PA too wide", S1Mode.SV39, GMode.SV48X4,
         lambda c: (read_only(c), c.set_ppn(final(c, 0), 1 << 33)),
         FaultKind.ACCESS, 1, 1, dict(s1_read=1, s1_write=0, g_read=1), FaultKind.PAGE,
         FaultKind.ACCESS),
        ("read-only G leaf, PA too wide", S1Mode.SV39, GMode.SV39X4,
         lambda c: (supervisor(c), c.update(final(c, 0), clear_bits=PTE_W),
                    c.set_ppn(final(c, 0), 1 << 31)),
         FaultKind.ACCESS, 1, 1, dict(s1_write=1, s1_dirty=1, g_read=1, g_write=0),
         FaultKind.GUEST_PAGE, FaultKind.ACCESS),
        ("bare stage 1, read-only G leaf, PA too wide", S1Mode.BARE, GMode.SV39X4,
         lambda c: (c.update(final(c, 0), clear_bits=PTE_W), c.set_ppn(final(c, 0), 1 << 32)),
         FaultKind.ACCESS, 1, 1, dict(s1_bare=1, g_read=1, g_write=0), FaultKind.GUEST_PAGE,
         FaultKind.ACCESS),
        # Out-of-range requests are answered in the L1 miss slot and never reach a walker
    ]


@cocotb.test()
async def test_fault_after_leaf(dut):
    """Faults found after a leaf keep its permissions, which come first for the waiting requests."""
    env = PtwEnv(dut, seed=19)
    await env.start()
    problems = []
    for number, case_fields in enumerate(leaf_order_cases()):
        name, s1_mode, g_mode, change, status, s1_leaf, g_leaf, fields, store, load = case_fields
        case = FaultCase(env, s1_mode, g_mode, 0x40 + number)
        change(case)
        first = len(env.responses)
        await run_walks(env, [(case.ctx, case.vpn)])
        result = env.responses[first][3]
        entry = result["entry"]
        got = dict(status=result["status"], s1_leaf=result["s1_leaf"], g_leaf=result["g_leaf"],
                   **{field: entry[field] for field in fields},
                   store=answer_kind(result, Access.STORE, 0, case.ctx),
                   load=answer_kind(result, Access.LOAD, 0, case.ctx))
        want = dict(status=status, s1_leaf=s1_leaf, g_leaf=g_leaf, **fields, store=store, load=load)
        dut._log.info(f"{name} ({MODE_NAMES[(s1_mode, g_mode)]}): {got}")
        if got != want:
            problems.append(f"{name}: got {got}, intended {want}")
        if load == FaultKind.GUEST_PAGE and result["gpa"] != (case.vpn if s1_mode == S1Mode.BARE else case.target) << 12:
            problems.append(f"{name}: gpa {result['gpa']:#x} is not the final guest page")
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_table_read_ignores_mxr(dut):
    """An execute-only G-stage leaf over a VS-stage table page ends the walk with an implicit
    guest-page fault although mstatus.MXR is set, whether the leaf is read or found in the G-stage
    walk cache. A load of the same guest page as data still passes through MXR."""
    env = PtwEnv(dut, seed=20)
    await env.start()
    problems = []
    plans = ((S1Mode.SV39, GMode.SV39X4, False), (S1Mode.SV39, GMode.SV39X4, True), (S1Mode.SV48, GMode.SV48X4, True))
    for number, (s1_mode, g_mode, cached) in enumerate(plans):
        name = f"{MODE_NAMES[(s1_mode, g_mode)]} {'cached' if cached else 'read'}"
        case = FaultCase(env, s1_mode, g_mode, 0x60 + number, mxr_g=1)
        guest = case.s1_table_guest(0)
        leaf = case.g_addr(guest, 0)
        case.update(leaf, clear_bits=PTE_R | PTE_W)

        # The table's guest page walked as data with a bare stage 1 leaves its leaf in the cache
        if cached:
            data_ctx = replace(case.ctx, s1_mode=S1Mode.BARE, s1_root=0)
            first = len(env.responses)
            await run_walks(env, [(data_ctx, guest)])
            result = env.responses[first][3]
            got = (result["status"], result["entry"]["g_read"], result["entry"]["g_execute"],
                   answer_kind(result, Access.LOAD, 0, data_ctx))
            if got != (FaultKind.NONE, 0, 1, FaultKind.NONE):
                problems.append(f"{name}: data walk of the table page gives status, g_read, "
                                f"g_execute, load answer {got}")

        reads = len(env.read_addresses)
        first = len(env.responses)
        await run_walks(env, [(case.ctx, case.vpn)])
        result = env.responses[first][3]
        table_gpa = guest * 4096 + (case.vpn & 0x1FF) * 8
        got = (result["status"], result["implicit"], result["g_stage"], result["gpa"],
               answer_kind(result, Access.LOAD, 0, case.ctx))
        want = (FaultKind.GUEST_PAGE, 1, 1, table_gpa, FaultKind.GUEST_PAGE)
        dut._log.info(f"{name}: status {result['status']} implicit {result['implicit']} "
                      f"gpa {result['gpa']:#x}")
        if got != want:
            problems.append(f"{name}: status, implicit, g_stage, gpa, load answer {got}, "
                            f"expected {want}")
        if (leaf in env.read_addresses[reads:]) == cached:
            problems.append(f"{name}: the G-stage leaf of the table page was "
                            f"{'read' if cached else 'not read'}")
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_stale_restart(dut):
    """Bumps and invalidations while walks are in flight, each with a page-table change."""
    env = PtwEnv(dut, seed=15)
    env.read_jitter = 20
    env.own_jitter = 20
    await env.start()
    for number, (s1_mode, g_mode) in enumerate(((S1Mode.SV39, GMode.BARE), (S1Mode.SV39, GMode.SV39X4),
                                                (S1Mode.SV48, GMode.SV48X4), (S1Mode.BARE, GMode.SV39X4))):
        space = Space(env, s1_mode, g_mode, asid=0x500 + number, vmid=0x50 + number)
        pages = []
        for _ in range(24):
            if space.s1 is None:
                vpn = space.random_target(PageSize.SIZE_4K, DATA_GUEST_FIRST)
                space.map_guest(vpn, PageSize.SIZE_4K)
                pages.append((vpn, space.gstage.path(vpn)[-1][1], vpn))
                continue
            vpn = space.random_vpn(PageSize.SIZE_4K)
            target = space.random_target(PageSize.SIZE_4K, DATA_GUEST_FIRST if space.gstage else DATA_HOST_FIRST)
            if space.s1.map(vpn, target, PageSize.SIZE_4K) is None:
                continue
            space.map_guest(target, PageSize.SIZE_4K)
            space.map_guest(target ^ 0x1, PageSize.SIZE_4K)
            pages.append((vpn, space.s1.leaf_addr(vpn)[0], target))

        def change(flip_owner):
            # Move every leaf to the neighbouring page, and give one data page away
            for vpn, addr, target in pages:
                pte = env.memory.get(addr)
                env.memory.write(addr, pte ^ (1 << 10))
            vpn, addr, target = pages[env.rng.randrange(len(pages))]
            host = target if space.gstage is None else None
            if flip_owner and host is not None:
                env.ownership.set_page(host, env.ownership.enclave + 9, granule=0)

        walks = [(space.ctx, env.rng.choice(pages)[0]) for _ in range(160)]
        start = env.cycle
        for step in range(12):
            at = start + 60 + step * 90 + env.rng.randrange(40)
            if step % 2 == 0:
                env.schedule(at, ("call", lambda: change(True)))
                env.schedule(at, ("bump",))
            else:
                inval = dict(virt=space.ctx.virt, asid_valid=1, asid=space.ctx.asid,
                             vmid_valid=space.ctx.virt, vmid=space.ctx.vmid, g_stage=0)
                if step % 4 == 3 and space.ctx.virt:
                    inval = dict(g_stage=1, vmid_valid=1, vmid=space.ctx.vmid)
                if space.s1 is None and not space.ctx.virt:
                    inval = dict(virt=0)
                env.schedule(at, ("call", lambda: change(False)))
                env.schedule(at, ("inval", inval))
        await run_walks(env, walks)
        stale_hits = [cycle for cycle, ctx, *_ in env.responses if env.stale_cause(ctx, cycle)]
        assert not stale_hits, f"answers in stale cycles {stale_hits}"
        dut._log.info(f"{MODE_NAMES[(s1_mode, g_mode)]}: {len(walks)} walks across 12 bumps and "
                      f"invalidations")


@cocotb.test()
async def test_errors_and_backpressure(dut):
    """Random read errors, check errors, ready low and answers out of order, in every mode pair."""
    env = PtwEnv(dut, seed=16)
    env.read_ready_chance = 0.6
    env.own_ready_chance = 0.5
    env.read_jitter = 35
    env.own_jitter = 35
    env.read_latency = 5
    env.own_latency = 3
    await env.start()
    walks = []
    for number, (s1_mode, g_mode) in enumerate(ALL_MODES):
        space = Space(env, s1_mode, g_mode, asid=0x600 + number, vmid=0x60 + number)
        sizes = space.s1_sizes() if s1_mode != S1Mode.BARE else [PageSize.SIZE_4K] * 4
        for size in sizes:
            walks += [(space.ctx, vpn) for vpn in space.add_leaf(size, requests=4)]
    addresses = list(env.memory.words())
    for addr in env.rng.sample(addresses, len(addresses) // 25):
        env.memory.set_word_error(addr)
    for ppn in env.rng.sample(sorted(env.ownership.pages), len(env.ownership.pages) // 30):
        env.ownership.errors.add(ppn)
    env.rng.shuffle(walks)
    await run_walks(env, walks + walks[:40])
    dut._log.info(f"results: {env.summary()}")
    statuses = {result["status"] for _, _, _, result, _ in env.responses}
    assert statuses == {FaultKind.NONE, FaultKind.ACCESS} | (statuses & {FaultKind.GUEST_PAGE, FaultKind.PAGE})


@cocotb.test()
async def test_stale_every_cycle(dut):
    """A bump or invalidation in each phase of one walk, the answer cycle included."""
    env = PtwEnv(dut, seed=17)
    await env.start()
    plans = ((S1Mode.SV39, GMode.BARE, True, 1), (S1Mode.SV39, GMode.BARE, False, 7),
             (S1Mode.SV39, GMode.SV39X4, True, 1), (S1Mode.SV39, GMode.SV39X4, False, 47))
    for number, (s1_mode, g_mode, warm, step) in enumerate(plans):
        space = Space(env, s1_mode, g_mode, asid=0x700 + number, vmid=0x70 + number)
        vpns = space.add_leaf(PageSize.SIZE_4K, requests=1)
        ctx, vpn = space.ctx, vpns[0]
        # An invalidation of the walk's own address space, which must restart it
        own_space = dict(virt=int(ctx.virt), asid_valid=1, asid=ctx.asid, vmid_valid=int(ctx.virt),
                         vmid=ctx.vmid)
        assert inval_covers_context(ctx, {**dict.fromkeys(("g_stage", "addr_valid", "vpn"), 0), **own_space})

        async def prepare():
            if warm:
                await run_walks(env, [(ctx, vpn)])
            else:
                env.schedule(env.cycle + 2, ("bump",))
            for _ in range(4):
                await FallingEdge(dut.clk_i)

        # A bump clears only the requester's stage-1 walk-cache entries, so the G-stage entries
        # of a first walk stay for every later one. The reference walk starts from that state.
        await prepare()
        await run_walks(env, [(ctx, vpn)])
        await prepare()
        submitted = env.cycle
        first = len(env.responses)
        await run_walks(env, [(ctx, vpn)])
        answer = env.responses[first][0] - submitted
        state = "warm" if warm else "cold"
        dut._log.info(f"{MODE_NAMES[(s1_mode, g_mode)]}: a {state} walk answers {answer} cycles after "
                      f"it is queued")

        late = 0
        for offset in range(0, answer + 2, step):
            await prepare()
            at = env.cycle + offset
            env.schedule(at, ("inval", own_space) if warm else ("bump",))
            first = len(env.responses)
            await run_walks(env, [(ctx, vpn)])
            cycle = env.responses[first][0]
            assert cycle != at, f"answered in the stale cycle {at}"
            late += cycle > env.cycle - 10 and cycle - (at - offset) > answer
        assert late, "no walk was delayed by its restart"


@cocotb.test()
async def test_epoch_hold(dut):
    """While a bump waits (hold high, no new check taken), a leaf whose data-page check was taken
    before the hold is answered when the check comes back, and walks that end in a fault without
    a check stay unanswered until the hold falls. The walkers' busy output is high while the
    checked leaf waits and low while only faults are held, or the bump could never go ahead."""
    env = PtwEnv(dut, seed=21)
    env.read_latency = 40
    env.own_latency = 40
    await env.start()
    space = Space(env, S1Mode.SV39, GMode.BARE, asid=0x900, vmid=0)
    ctx = space.ctx
    enclave = env.ownership.enclave

    # Four pages of one leaf table: two leaves, an invalid PTE and a PTE that reads with an error
    base = space.random_vpn(PageSize.SIZE_4K) & ~0x1FF
    targets, ptes = {}, {}
    for offset in (0, 2, 3):
        targets[offset] = space.random_target(PageSize.SIZE_4K, DATA_HOST_FIRST)
        env.ownership.set_page(targets[offset], enclave)
        ptes[offset] = space.s1.map(base + offset, targets[offset], PageSize.SIZE_4K)
        assert ptes[offset] is not None, f"page {base + offset:#x} could not be mapped"
    env.memory.set_word_error(ptes[3])
    leaf, faults = base + 2, (base + 1, base + 3)
    for vpn, status in ((leaf, FaultKind.NONE), (faults[0], FaultKind.PAGE), (faults[1], FaultKind.ACCESS)):
        assert env.expected(ctx, vpn).status == status, f"the model gives vpn {vpn:#x} another status"

    # Non-leaf levels into the walk cache, so that the faulting walks need no check
    await run_walks(env, [(ctx, base)])

    rise = {}

    def hold_on_leaf_check(check):
        if check["ppn"] == targets[2] and not env.hold:
            env.hold = True
            rise["cycle"] = check["cycle"] + 1
            rise["check"] = check

    env.check_hooks.append(hold_on_leaf_check)
    env.busy_log = {}
    first = len(env.responses)
    env.submit(ctx, leaf)
    while not env.hold:
        await FallingEdge(dut.clk_i)
    for vpn in faults:
        env.submit(ctx, vpn)
    while env.cycle < rise["cycle"] + 300:
        await FallingEdge(dut.clk_i)
    env.hold = False
    fall = env.cycle + 1
    await env.drain()
    env.check_errors()
    env.check_hooks.remove(hold_on_leaf_check)

    answers = {vpn: cycle for cycle, _, vpn, _, _ in env.responses[first:]}
    assert set(answers) == {leaf, *faults}, f"answers for {sorted(answers)}"
    fault_reads = [due for addr, cycle, due in env.read_log if cycle >= rise["cycle"]]
    ready = max(fault_reads + [answers[leaf]])
    dut._log.info(f"hold from cycle {rise['cycle']} to {fall}: leaf answered at {answers[leaf]}, "
                  f"faults at {[answers[vpn] for vpn in faults]}, last fault read back at {ready}")
    problems = []
    if len(fault_reads) != len(faults):
        problems.append(f"{len(fault_reads)} PTE reads during the hold, the faulting walks need "
                        f"{len(faults)}")
    if ready + 100 > fall:
        problems.append("the faulting walks were not over well before the hold fell")
    check = rise["check"]
    if not rise["cycle"] < check["answer"] < answers[leaf] < fall:
        problems.append(f"leaf checked at {check['answer']} and answered at {answers[leaf]}, "
                        f"expected inside the hold from {rise['cycle']} to {fall}")
    for vpn in faults:
        if answers[vpn] < fall:
            problems.append(f"fault of vpn {vpn:#x} answered at {answers[vpn]}, before the hold fell")
    idle = [cycle for cycle in range(check["answer"] + 1, answers[leaf] + 1)
            if not env.busy_log[cycle]]
    if idle:
        problems.append(f"busy low at cycles {idle[:4]} with the checked leaf not yet answered")
    held = [cycle for cycle in range(ready + 50, fall) if env.busy_log[cycle]]
    if held:
        problems.append(f"busy high at cycles {held[:4]} with only faults held")
    env.busy_log = None
    assert not problems, "; ".join(problems)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with walks, reads and checks in flight, then walks again from the first cycle after it."""
    env = PtwEnv(dut, seed=18)
    env.read_jitter = 10
    await env.start()
    space = Space(env, S1Mode.SV39, GMode.SV39X4, asid=0x800, vmid=0x80)
    walks = []
    for size in space.s1_sizes():
        walks += [(space.ctx, vpn) for vpn in space.add_leaf(size, requests=4)]
    for round_number in range(3):
        for ctx, vpn in walks:
            env.submit(ctx, vpn)
        for _ in range(150 + 70 * round_number):
            await FallingEdge(dut.clk_i)
        answered = len(env.responses)
        await env.reset()
        # The walks dropped by the reset are queued again and must all finish
        await env.drain()
        env.check_errors()
        dut._log.info(f"reset {round_number}: {answered} answers before it, {len(env.responses)} after")
    assert len(env.responses) >= 3 * len(walks)
