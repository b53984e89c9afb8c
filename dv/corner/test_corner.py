"""Directed corner tests of translation, permissions and fences at the top level."""

from collections import Counter
from itertools import product

import cocotb

from model import (Access, CsrSelect, FaultKind, FenceKind, GMode, OwnState, PageSize, Priv,
                   S1Mode, leaf_pte, make_pte, owned_by, satp_value)
from model.constants import PTE_N

from corner_env import (FETCH, GB1, KB4, LOAD, MB2, STORE, batch, begin, check_latest, envcfg_word,
                        leaf_reads, mismatch, predict, queue_csrs, require, settle, status_word,
                        submit, write_csrs)

import tb_regs as regs  # noqa: E402
from tb_bench import AXI_DECERR, AXI_SLVERR  # noqa: E402
from tb_env import LOG_BASE  # noqa: E402

PERMS = ("r", "rw", "x", "rx", "rwx")
ACCESSES = (Access.LOAD, Access.STORE, Access.AMO, Access.EXEC)
PBMT_SHIFT = 61


# Overlapping entries after a partial fence

def old_or_new(request, old, new):
    if mismatch(request, new) is None:
        return "new"
    if mismatch(request, old) is None:
        return "old"
    return None


def map_fillers(env, space, va_base, count):
    block = env.data(PageSize.SIZE_2M)
    env.own_page(block, MB2, 0, key=4)
    vas = []
    for index in range(count):
        va = va_base + index * KB4
        space.map(va, block + index * KB4, PageSize.SIZE_4K, "rwx")
        vas.append(va)
    return vas


class OverlapRound:
    """Sixteen 4 KiB leaves cached, then rewritten as one larger leaf and fenced in part.

    kind napot: a 64 KiB leaf over the sixteen pages, fence of the first page's address (at
    the VS stage for a guest space). kind global: global 4 KiB leaves under a later 2 MiB leaf, fence of the ASID, which
    leaves the global entries valid. kind superpage: non-global 4 KiB leaves under a later
    2 MiB leaf, fence of the first page's address.
    """

    def __init__(self, env, node, space, asid, base, kind, new_owner=0, new_global=False):
        self.env = env
        self.node = node
        self.space = space
        self.virt = space.virt
        self.asid = asid
        self.base = base
        self.kind = kind
        self.leaf = PageSize.SIZE_64K if kind == "napot" else PageSize.SIZE_2M
        span = (1 << 16) if kind == "napot" else MB2
        step = span // 16
        self.olds = [base + index * step for index in range(16)]
        # The 2 MiB leaf is installed through a page that was never cached, so that a walk
        # cache still holding the old level-1 pointer can only give an old answer there.
        self.install = self.olds[0] if kind == "napot" else base + step // 2
        self.targets = self.olds if kind == "global" else self.olds[1:]
        for va in self.olds + ([] if self.install in self.olds else [self.install]):
            pa = env.data()
            env.own_page(pa, KB4, 0, key=3, uniform=False)
            space.map(va, pa, PageSize.SIZE_4K, "rx", glob=kind == "global")
        self.block = env.data(PageSize.SIZE_2M)
        self.new_owner = new_owner
        self.new_global = new_global
        if new_owner:
            env.own_page(self.block, MB2, new_owner, key=new_owner, state=OwnState.SHARED_WRITE)
        else:
            env.own_page(self.block, MB2, 0, key=9)
        self.old = {}
        self.new = {}

    def addresses(self, accesses):
        return [(access, va + 8 * (int(access) + 3)) for va in self.targets for access in accesses]

    def remember(self, table, accesses):
        for access, va in self.addresses(accesses):
            table[(access, va)] = predict(self.env, self.node, va, access, virt=self.virt)

    async def remap(self, accesses):
        self.remember(self.old, accesses)
        self.space.map(self.base, self.block, self.leaf, "rwx", glob=self.new_global)
        self.remember(self.new, accesses)
        if self.kind == "global":
            await self.env.fence_wait(self.node, FenceKind.SFENCE_VMA, asid_or_vmid=self.asid)
        elif self.virt:
            await self.env.fence_wait(self.node, FenceKind.HFENCE_VVMA, addr=self.olds[0],
                                      asid_or_vmid=self.asid, vmid=self.space.vmid)
        else:
            await self.env.fence_wait(self.node, FenceKind.SFENCE_VMA, addr=self.olds[0],
                                      asid_or_vmid=self.asid)

    async def install_new(self, accesses):
        """Access the install page; returns True when the larger leaf answered."""
        items = [(access, self.install + 0x30 + int(access) * 8, {"virt": self.virt})
                 for access in accesses]
        expected = [predict(self.env, self.node, va, access, virt=self.virt)
                    for access, va, _ in items]
        requests = await batch(self.env, self.node, items)
        if self.kind == "napot":
            for request, result in zip(requests, expected):
                require(self.env, mismatch(request, result) is None,
                        f"napot round: the fenced page must give the 64 KiB leaf: "
                        f"{request.describe()} (model: {result.describe()})")
        return all(mismatch(request, result) is None for request, result in zip(requests, expected))

    async def probe(self, accesses, tally, what, one_by_one=False):
        items = [(access, va, {"virt": self.virt}) for access, va in self.addresses(accesses)]
        if one_by_one:
            requests = []
            for item in items:
                requests += await batch(self.env, self.node, [item])
        else:
            requests = await batch(self.env, self.node, items)
        problems = []
        for request in requests:
            key = (Access(request.access), request.vaddr)
            verdict = old_or_new(request, self.old[key], self.new[key])
            tally[verdict] += 1
            if verdict is None:
                problems.append(f"{request.describe()} (old: {self.old[key].describe()}; new: "
                                f"{self.new[key].describe()})")
        require(self.env, not problems, f"{what}: answer is neither the old nor the new "
                                        f"translation: " + "; ".join(problems[:3]))
        return requests


async def warm(env, node, vas, accesses, virt=False):
    await batch(env, node, [(access, va + 0x10, {"virt": virt}) for va in vas
                            for access in accesses])


@cocotb.test()
async def overlap_l1_partial_fence(dut):
    env = await begin(dut, 301, watchdog=200000)
    node = 0
    asid = 7
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=asid)
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=asid, vmid=11)
    await env.select(node, space)
    await env.select(node, guest)
    fillers = map_fillers(env, space, 0x7_0000_0000, 32)
    installs = Counter()
    tally = Counter()
    rounds = list(product(("napot", "global", "superpage", "guest"), ("new_high", "new_low",
                                                                      "full")))
    for index, (kind, order) in enumerate(rounds):
        new_owner = 9 if kind == "global" and order != "full" else 0
        job = OverlapRound(env, node, guest if kind == "guest" else space, asid,
                           0x1_0000_0000 + index * 2 * MB2, "napot" if kind == "guest" else kind,
                           new_owner=new_owner, new_global=kind == "napot" and order == "new_low")
        accesses = (Access.LOAD, Access.STORE, Access.EXEC)
        await env.fence_wait(node, FenceKind.SFENCE_VMA)
        await env.fence_wait(node, FenceKind.HFENCE_GVMA)

        # Fillers before or after the old entries move where the new entry lands
        if order == "new_low":
            await warm(env, node, fillers[:12], (Access.LOAD, Access.EXEC))
        await warm(env, node, job.olds, (Access.LOAD, Access.EXEC), virt=job.virt)
        if order == "new_high":
            await warm(env, node, fillers[:12], (Access.LOAD, Access.EXEC))
        elif order == "full":
            await warm(env, node, fillers, (Access.LOAD, Access.EXEC))
        elif kind != "global":
            for filler in fillers[:12]:
                await env.fence_wait(node, FenceKind.SFENCE_VMA, addr=filler, asid_or_vmid=asid)

        await job.remap(accesses)
        installed = await job.install_new((Access.LOAD, Access.EXEC))
        installs[(job.kind, installed)] += 1
        before = Counter(tally)
        await job.probe(accesses, tally, f"L1 round {kind}/{order}")
        seen = tally - before
        dut._log.info("L1 round %s/%s: larger leaf installed %s, answers %s", kind, order,
                      installed, dict(seen))
    dut._log.info("L1 overlap: %s, installs %s", dict(tally), dict(installs))
    require(env, installs[("napot", True)] == 6, f"the 64 KiB leaf was not installed in every "
                                                 f"napot round: {dict(installs)}")
    await env.finish()


@cocotb.test()
async def overlap_l2_partial_fence(dut):
    env = await begin(dut, 302, watchdog=200000)
    node = 1
    asid = 8
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=asid)
    await env.select(node, space)
    fillers = map_fillers(env, space, 0x7_0000_0000, 56)
    tally = Counter()
    slow = []
    for index, kind in enumerate(("napot", "global", "superpage", "napot")):
        job = OverlapRound(env, node, space, asid, 0x2_0000_0000 + index * 2 * MB2, kind,
                           new_global=index == 3)
        await env.fence_wait(node, FenceKind.SFENCE_VMA)
        await warm(env, node, job.olds, (Access.LOAD,))
        await job.remap((Access.LOAD, Access.STORE, Access.EXEC))
        installed = await job.install_new((Access.LOAD,))

        # The instruction TLB holds none of these pages, so the L2 answers each fetch
        requests = await job.probe((Access.EXEC,), tally, f"L2 round {kind}, fetches",
                                   one_by_one=True)
        slow += [request.describe() for request in requests if request.latency > 5]

        # Evict the data TLB, then loads and stores miss in it and hit in the L2
        await warm(env, node, fillers, (Access.LOAD,))
        requests = await job.probe((Access.LOAD, Access.STORE), tally, f"L2 round {kind}, data")
        fast = sum(1 for request in requests if request.latency <= 5)
        dut._log.info("L2 round %s: larger leaf installed %s, %d of %d data answers within "
                      "five cycles", kind, installed, fast, len(requests))
    dut._log.info("L2 overlap: %s", dict(tally))
    require(env, not slow, "fetches that should hit in the L2 answered late: " + "; ".join(slow[:3]))
    await env.finish()


# Svnapot and Svpbmt in both stages

@cocotb.test()
async def napot_pbmt_two_stages(dut):
    env = await begin(dut, 303, watchdog=150000)
    node = 2
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=4)
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=3, vmid=5)
    await env.select(node, host)
    await env.select(node, guest)
    shapes = ((PageSize.SIZE_64K, PageSize.SIZE_4K), (PageSize.SIZE_4K, PageSize.SIZE_64K),
              (PageSize.SIZE_64K, PageSize.SIZE_64K))
    guest_va = 0x2000_0000
    host_va = 0x5000_0000
    tally = Counter()
    pbmts = Counter()
    for menv, henv in product((False, True), repeat=2):
        await write_csrs(env, node, [(CsrSelect.MENVCFG, envcfg_word(menv)),
                                     (CsrSelect.HENVCFG, envcfg_word(henv))])
        # A change of PBMTE is followed by fences, as software must
        await env.fence_wait(node, FenceKind.HFENCE_GVMA)
        await env.fence_wait(node, FenceKind.SFENCE_VMA)
        items = []
        for index, (vs_pbmt, g_pbmt) in enumerate(product(range(3), repeat=2)):
            s1_size, g_size = shapes[index % 3]
            block = env.data(PageSize.SIZE_2M)
            env.own_page(block, MB2, 0, key=index + 1)
            guest.map(guest_va, block, s1_size, "rwx", g_size=g_size, pbmt=vs_pbmt,
                      g_fields={"pbmt": g_pbmt})
            for access, offset in ((Access.LOAD, 0x18), (Access.STORE, 0x220),
                                   (Access.EXEC, 0x440), (Access.LOAD, 0x9018)):
                items.append((access, guest_va + offset, {"virt": True}))
            guest_va += 0x10_0000
        for pbmt in range(3):
            block = env.data(PageSize.SIZE_2M)
            env.own_page(block, MB2, 0, key=20 + pbmt)
            host.map(host_va, block, PageSize.SIZE_64K, "rwx", pbmt=pbmt)
            items += [(Access.LOAD, host_va + 0x28, {}), (Access.STORE, host_va + 0x5028, {})]
            host_va += 0x10_0000
        requests = await batch(env, node, items)
        tally += check_latest(env, requests, f"menvcfg.PBMTE {int(menv)} henvcfg.PBMTE {int(henv)}")
        pbmts.update(request.resp["pbmt"] for request in requests if not request.fault)
        # The same pages again, now from the TLBs
        requests = await batch(env, node, [(access, va + 0x100, options)
                                           for access, va, options in items])
        tally += check_latest(env, requests, f"menvcfg.PBMTE {int(menv)} henvcfg.PBMTE "
                                             f"{int(henv)}, cached")
    dut._log.info("napot and pbmt outcomes %s, pbmt values %s", dict(tally), dict(pbmts))
    require(env, set(pbmts) == {0, 1, 2}, f"not every PBMT value was translated: {dict(pbmts)}")
    await env.finish()


@cocotb.test()
async def reserved_encodings_two_stages(dut):
    env = await begin(dut, 304, watchdog=80000)
    node = 3
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=7)
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=6, vmid=8)
    await env.select(node, host, pbmte=True)
    await env.select(node, guest, pbmte=True)
    windows = {"va": 0x4000_0000, "gpa": 0x8000_0000}

    def fresh(space=guest, s1_size=PageSize.SIZE_4K, g_size=None, **fields):
        """A page in a 2 MiB window of its own, at both stages."""
        va = windows["va"]
        windows["va"] += MB2
        block = env.data(PageSize.SIZE_2M)
        env.own_page(block, MB2, 0, key=12)
        if space is host:
            host.map(va, block, s1_size, "rwx", **fields)
            return va, None, block
        gpa = windows["gpa"]
        windows["gpa"] += MB2
        guest.map(va, block, s1_size, "rwx", g_size=g_size, gpa=gpa, **fields)
        return va, gpa, block

    def table_page(va):
        gpa = guest.stage1.pte_address(va, 0) & ~(KB4 - 1)
        return gpa, guest.stage1.space.backing[gpa]

    def rwx(ppn, **bits):
        return make_pte(ppn, r=True, w=True, x=True, a=True, d=True, **bits)

    def pbmt_on(word, value):
        return word | value << PBMT_SHIFT

    async def run(cases, what):
        items = []
        for name, kind, va, virt in cases:
            for access in (Access.LOAD, Access.STORE, Access.EXEC):
                outcome = predict(env, node, va + 0x48, access, virt=virt)
                require(env, outcome.fault == kind, f"case '{name}' gives {outcome.describe()} in "
                                                    f"the model, not {kind.name}")
                items.append((access, va + 0x48, {"virt": virt, "note": name}))
        requests = await batch(env, node, items)
        return check_latest(env, requests, what)

    # PBMTE set at both levels
    cases = []
    va, gpa, block = fresh(pbmt=3)
    cases.append(("VS leaf PBMT 3", FaultKind.PAGE, va, True))
    va, gpa, block = fresh(g_fields={"pbmt": 3})
    cases.append(("G-stage leaf PBMT 3", FaultKind.GUEST_PAGE, va, True))
    va, gpa, block = fresh(pbmt=3, g_fields={"pbmt": 3})
    cases.append(("PBMT 3 at both stages", FaultKind.PAGE, va, True))
    va, gpa, block = fresh()
    table_gpa, table_host = table_page(va)
    guest.gstage.set_pte(table_gpa, 0, leaf_pte(table_host, "rw", user=True, pbmt=3))
    cases.append(("G-stage leaf of a VS table page PBMT 3", FaultKind.GUEST_PAGE, va, True))
    va, gpa, block = fresh()
    guest.stage1.set_pte(va, 0, rwx((gpa >> 12) | 0x4, n=True))
    cases.append(("VS leaf N with PPN[3:0] 0100", FaultKind.PAGE, va, True))
    va, gpa, block = fresh()
    guest.gstage.set_pte(gpa, 0, rwx(block >> 12, u=True, n=True))
    cases.append(("G-stage leaf N with PPN[3:0] 0000", FaultKind.GUEST_PAGE, va, True))
    va, gpa, block = fresh(s1_size=PageSize.SIZE_2M, g_size=PageSize.SIZE_2M)
    guest.stage1.set_pte(va, 1, rwx(gpa >> 12, n=True))
    cases.append(("VS 2 MiB leaf with N", FaultKind.PAGE, va, True))
    va, gpa, block = fresh(g_size=PageSize.SIZE_2M)
    guest.gstage.set_pte(gpa, 1, rwx(block >> 12, u=True, n=True))
    cases.append(("G-stage 2 MiB leaf with N", FaultKind.GUEST_PAGE, va, True))
    va, gpa, block = fresh()
    guest.stage1.set_pte(va, 1, guest.stage1.get_pte(va, 1) | PTE_N)
    cases.append(("VS pointer with N", FaultKind.PAGE, va, True))
    va, gpa, block = fresh()
    guest.stage1.set_pte(va, 1, pbmt_on(guest.stage1.get_pte(va, 1), 1))
    cases.append(("VS pointer with PBMT", FaultKind.PAGE, va, True))
    va, gpa, block = fresh()
    guest.gstage.set_pte(gpa, 1, pbmt_on(guest.gstage.get_pte(gpa, 1), 2))
    cases.append(("G-stage pointer with PBMT", FaultKind.GUEST_PAGE, va, True))
    va, gpa, block = fresh()
    table_gpa, table_host = table_page(va)
    guest.gstage.set_pte(table_gpa, 0, make_pte((table_host >> 12 & ~0xF) | 0x3, r=True, w=True,
                                                u=True, a=True, d=True, n=True))
    cases.append(("G-stage leaf of a VS table page with N", FaultKind.GUEST_PAGE, va, True))
    va, gpa, block = fresh(s1_size=PageSize.SIZE_64K, g_size=PageSize.SIZE_64K, pbmt=2,
                           g_fields={"pbmt": 1})
    cases.append(("VS PBMT 2 over G-stage PBMT 1", FaultKind.NONE, va, True))
    va, gpa, block = fresh(host, pbmt=3)
    cases.append(("satp leaf PBMT 3", FaultKind.PAGE, va, False))
    va, gpa, block = fresh(host, s1_size=PageSize.SIZE_2M)
    host.stage1.set_pte(va, 1, rwx(block >> 12, n=True))
    cases.append(("satp 2 MiB leaf with N", FaultKind.PAGE, va, False))
    tally = await run(cases, "reserved encodings with PBMTE set")

    # PBMTE clear at the G-stage or at the VS stage only
    for menv, henv in ((False, False), (True, False)):
        await write_csrs(env, node, [(CsrSelect.MENVCFG, envcfg_word(menv)),
                                     (CsrSelect.HENVCFG, envcfg_word(henv))])
        await env.fence_wait(node, FenceKind.HFENCE_GVMA)
        await env.fence_wait(node, FenceKind.SFENCE_VMA)
        cases = []
        va, gpa, block = fresh(pbmt=3)
        cases.append(("VS leaf PBMT 3", FaultKind.PAGE, va, True))
        va, gpa, block = fresh(pbmt=1)
        cases.append(("VS leaf PBMT 1", FaultKind.PAGE, va, True))
        va, gpa, block = fresh(g_fields={"pbmt": 3})
        cases.append(("G-stage leaf PBMT 3", FaultKind.GUEST_PAGE, va, True))
        va, gpa, block = fresh(g_fields={"pbmt": 1})
        cases.append(("G-stage leaf PBMT 1", FaultKind.NONE if menv else FaultKind.GUEST_PAGE,
                      va, True))
        va, gpa, block = fresh(host, pbmt=2)
        cases.append(("satp leaf PBMT 2", FaultKind.NONE if menv else FaultKind.PAGE, va, False))
        tally += await run(cases, f"menvcfg.PBMTE {int(menv)} henvcfg.PBMTE {int(henv)}")
    dut._log.info("reserved encodings: %s", dict(tally))
    await env.finish()


# Permission matrix

@cocotb.test()
async def permissions_stage1(dut):
    env = await begin(dut, 305, watchdog=150000)
    node = 3
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=2)
    await env.select(node, space)
    block = env.data(PageSize.SIZE_2M)
    env.own_page(block, MB2, 0, key=5)
    pages = []
    for index, (perms, user) in enumerate(product(PERMS, (False, True))):
        va = 0x3000_0000 + index * KB4
        space.map(va, block + index * KB4, PageSize.SIZE_4K, perms, user=user)
        pages.append(va)
    tally = Counter()
    for sum_bit, mxr in product((False, True), repeat=2):
        await write_csrs(env, node, [(CsrSelect.MSTATUS, status_word(sum_bit, mxr))])
        items = [(access, va + 0x10 * (int(access) + 1), {"priv": priv})
                 for va in pages for priv in (Priv.U, Priv.S) for access in ACCESSES]
        requests = await batch(env, node, items)
        tally += check_latest(env, requests, f"mstatus.SUM {int(sum_bit)} MXR {int(mxr)}")
    dut._log.info("stage-1 permission outcomes %s", dict(tally))
    require(env, tally["NONE"] and tally["PAGE"], f"the matrix gave only {dict(tally)}")
    await env.finish()


@cocotb.test()
async def permissions_two_stage(dut):
    env = await begin(dut, 306, watchdog=200000)
    node = 0
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=4, vmid=6)
    await env.select(node, guest)
    block = env.data(PageSize.SIZE_2M)
    env.own_page(block, MB2, 0, key=6)
    shapes = [(perms, user, "rwx", True) for perms in PERMS for user in (False, True)]
    shapes += [("rwx", False, g_perms, True) for g_perms in ("r", "rw", "x", "rx")]
    shapes += [("x", False, "x", True), ("x", False, "r", True), ("r", True, "x", True),
               ("rx", True, "x", True), ("rwx", False, "rwx", False), ("rwx", True, "rwx", False)]
    pages = []
    for index, (perms, user, g_perms, g_user) in enumerate(shapes):
        va = 0x3000_0000 + index * KB4
        guest.map(va, block + index * KB4, PageSize.SIZE_4K, perms, user=user, g_perms=g_perms,
                  g_fields={"user": g_user})
        pages.append(va)
    settings = [(False, False, False, True), (True, False, False, False),
                (False, True, False, True), (False, False, True, False), (True, True, True, False)]
    tally = Counter()
    for vs_sum, vs_mxr, m_mxr, m_sum in settings:
        await write_csrs(env, node, [(CsrSelect.VSSTATUS, status_word(vs_sum, vs_mxr)),
                                     (CsrSelect.MSTATUS, status_word(m_sum, m_mxr))])
        items = []
        for va, priv in product(pages, (Priv.U, Priv.S)):
            for access in ACCESSES:
                items.append((access, va + 0x10 * (int(access) + 1), {"priv": priv, "virt": True}))
            items.append((Access.LOAD, va + 0x60, {"priv": priv, "virt": True, "hlvx": True}))
        requests = await batch(env, node, items)
        tally += check_latest(env, requests, f"vsstatus.SUM {int(vs_sum)} MXR {int(vs_mxr)}, "
                                             f"mstatus.SUM {int(m_sum)} MXR {int(m_mxr)}")
    dut._log.info("two-stage permission outcomes %s", dict(tally))
    require(env, tally["NONE"] and tally["PAGE"] and tally["GUEST_PAGE"],
            f"the matrix gave only {dict(tally)}")
    await env.finish()


# A and D bits

@cocotb.test()
async def accessed_dirty_clear(dut):
    env = await begin(dut, 307, watchdog=80000)
    node = 1
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=2)
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=3, vmid=4)
    await env.select(node, host)
    await env.select(node, guest)
    windows = {"va": 0x2000_0000}
    cases = []

    def fresh(space, name, kind_by_access, s1_size=PageSize.SIZE_4K, g_size=None, **fields):
        va = windows["va"]
        windows["va"] += MB2
        block = env.data(PageSize.SIZE_2M)
        env.own_page(block, MB2, 0, key=13)
        space.map(va, block, s1_size, "rwx", g_size=g_size, **fields)
        cases.append((name, va, space.virt, kind_by_access))
        return va

    every = {access: FaultKind.PAGE for access in ACCESSES}
    writes = {Access.LOAD: FaultKind.NONE, Access.EXEC: FaultKind.NONE,
              Access.STORE: FaultKind.PAGE, Access.AMO: FaultKind.PAGE}
    guest_every = {access: FaultKind.GUEST_PAGE for access in ACCESSES}
    guest_writes = {access: (FaultKind.GUEST_PAGE if kind else kind) for access, kind in writes.items()}
    fine = {access: FaultKind.NONE for access in ACCESSES}

    fresh(host, "satp leaf A clear", every, accessed=False)
    dirty_va = fresh(host, "satp leaf D clear", writes, dirty=False)
    fresh(host, "satp 2 MiB leaf A clear", every, s1_size=PageSize.SIZE_2M, accessed=False)
    fresh(host, "satp 64 KiB leaf D clear", writes, s1_size=PageSize.SIZE_64K, dirty=False)
    fresh(guest, "VS leaf A clear", every, accessed=False)
    vs_dirty_va = fresh(guest, "VS leaf D clear", writes, dirty=False)
    fresh(guest, "G-stage leaf A clear", guest_every, g_fields={"accessed": False})
    g_dirty_va = fresh(guest, "G-stage leaf D clear", guest_writes, g_fields={"dirty": False})
    fresh(guest, "G-stage 2 MiB leaf D clear", guest_writes, g_size=PageSize.SIZE_2M,
          g_fields={"dirty": False})
    fresh(guest, "A clear at both stages", every, accessed=False, g_fields={"accessed": False})
    for name, accessed, dirty, kinds in (("A clear", False, True, guest_every),
                                         ("D clear", True, False, fine)):
        va = fresh(guest, f"G-stage leaf of a VS table page {name}", kinds)
        table_gpa = guest.stage1.pte_address(va, 0) & ~(KB4 - 1)
        table_host = guest.stage1.space.backing[table_gpa]
        guest.gstage.set_pte(table_gpa, 0, leaf_pte(table_host, "rw", user=True, accessed=accessed,
                                                    dirty=dirty))

    writes_before = len(env.bench.memory.writes)
    items = []
    for name, va, virt, kinds in cases:
        for access in ACCESSES:
            outcome = predict(env, node, va + 0x38, access, virt=virt)
            require(env, outcome.fault == kinds[access],
                    f"case '{name}' {access.name} gives {outcome.describe()} in the model")
            items.append((access, va + 0x38, {"virt": virt, "note": name}))
    requests = await batch(env, node, items)
    tally = check_latest(env, requests, "A or D clear")
    # Again, with the pages that allow loads now cached
    requests = await batch(env, node, items)
    tally += check_latest(env, requests, "A or D clear, second pass")

    # Software sets D and fences, then stores pass
    host.map(dirty_va, host.stage1.lookup(dirty_va), PageSize.SIZE_4K, "rwx")
    await env.fence_wait(node, FenceKind.SFENCE_VMA, addr=dirty_va, asid_or_vmid=2)
    vs_gpa = guest.stage1.lookup(vs_dirty_va)
    guest.stage1.map(vs_dirty_va, vs_gpa, PageSize.SIZE_4K, "rwx")
    await env.fence_wait(node, FenceKind.HFENCE_VVMA, addr=vs_dirty_va, vmid=4)
    g_gpa = guest.stage1.lookup(g_dirty_va)
    guest.gstage.map(g_gpa, guest.gstage.lookup(g_gpa), PageSize.SIZE_4K, "rwx", user=True)
    await env.fence_wait(node, FenceKind.HFENCE_GVMA, asid_or_vmid=4)
    requests = await batch(env, node, [(access, va + 0x40, {"virt": virt})
                                       for va, virt in ((dirty_va, False), (vs_dirty_va, True),
                                                        (g_dirty_va, True))
                                       for access in (Access.STORE, Access.AMO)])
    check_latest(env, requests, "stores after D was set and fenced")
    require(env, not any(request.fault for request in requests),
            "a store faulted after software set D and fenced: "
            + "; ".join(request.describe() for request in requests if request.fault))

    written = [item for item in env.bench.memory.writes[writes_before:] if item[0] == node]
    require(env, not written, "the block wrote memory: " + ", ".join(
        f"{address:#x} at cycle {cycle}" for _, cycle, address, _ in written[:4]))
    dut._log.info("A and D outcomes %s", dict(tally))
    await env.finish()


# Bus errors on every kind of table read

@cocotb.test()
async def axi_errors_two_stage(dut):
    env = await begin(dut, 308, watchdog=100000)
    node = 2
    memory = env.bench.memory
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=5, vmid=3)
    await env.select(node, guest)
    cases = []
    va_next = [0x1_0000_0000]
    gpa_next = [0x1_0000_0000]

    def fresh(space=guest, gpa_window=False):
        """A page in a 1 GiB VA window of its own, in a 1 GiB GPA window when asked."""
        va = va_next[0]
        va_next[0] += GB1
        block = env.data(PageSize.SIZE_2M)
        env.own_page(block, MB2, space.enclave, key=space.enclave + 1)
        gpa = None
        if gpa_window:
            gpa = gpa_next[0]
            gpa_next[0] += GB1
        space.map(va, block, PageSize.SIZE_4K, "rwx", gpa=gpa)
        return va, block

    for resp in (AXI_SLVERR, AXI_DECERR):
        name = "SLVERR" if resp == AXI_SLVERR else "DECERR"
        va, _ = fresh()
        memory.set_error(guest.stage1.host_pte_address(va, 0), resp)
        cases.append((f"{name} on the VS leaf PTE", guest, va))
        va, _ = fresh()
        memory.set_error(guest.stage1.host_pte_address(va, 1), resp)
        cases.append((f"{name} on a VS pointer PTE", guest, va))
        va, _ = fresh(gpa_window=True)
        memory.set_error(guest.gstage.host_pte_address(guest.stage1.lookup(va), 0), resp)
        cases.append((f"{name} on the G-stage leaf PTE of the data page", guest, va))
        va, _ = fresh(gpa_window=True)
        memory.set_error(guest.gstage.host_pte_address(guest.stage1.lookup(va), 1), resp)
        cases.append((f"{name} on a G-stage pointer PTE of the data page", guest, va))
        # A guest of its own, so that only its VS table pages lose their G-stage leaf
        other = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=5, vmid=20 + resp)
        va, _ = fresh(other)
        memory.set_error(other.gstage.host_pte_address(other.stage1.root, 0), resp)
        cases.append((f"{name} on the G-stage PTE of a VS table page", other, va))
        # Data page whose page entry word answers with an error
        va, block = fresh()
        env.own_page(block, KB4, 0, key=1, uniform=False)
        memory.set_error(env.own.page_entry_address(block), resp)
        cases.append((f"{name} on the page entry of the data page", guest, va))
        # Stage-1 table pages of an enclave whose page entries answer with an error
        enclave = 5 + resp
        owned = env.space(enclave, S1Mode.SV39, GMode.SV39X4, asid=5, vmid=30 + resp)
        va, _ = fresh(owned)
        table = min(owned.stage1.host_pages())
        env.own.set_page(table, owned_by(enclave, key=enclave))
        env.own_dirty = True
        memory.set_error(env.own.page_entry_address(table), resp)
        cases.append((f"{name} on the page entry of a VS table page", owned, va))

    async def run(space, va, name):
        await env.select(node, space)
        items = []
        for access in (Access.LOAD, Access.STORE, Access.EXEC):
            outcome = predict(env, node, va + 0x50, access, virt=True)
            require(env, outcome.fault == FaultKind.ACCESS,
                    f"case '{name}' gives {outcome.describe()} in the model")
            items.append((access, va + 0x50, {"virt": True, "note": name}))
        requests = await batch(env, node, items)
        check_latest(env, requests, name)

    for name, space, va in cases:
        await run(space, va, name)

    # G-stage table pages whose page entries answer with an error, which denies every host
    # table page, so it comes last and the error is taken away afterwards
    for resp in (AXI_SLVERR, AXI_DECERR):
        name = "SLVERR" if resp == AXI_SLVERR else "DECERR"
        last = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=5, vmid=40 + resp)
        va, _ = fresh(last)
        table = min(last.gstage.host_pages())
        env.own.set_page(table, owned_by(0, key=0))
        env.own_dirty = True
        entry = env.own.page_entry_address(table)
        memory.set_error(entry, resp)
        await run(last, va, f"{name} on the page entry of a G-stage table page")
        memory.clear_error(entry)
        env.own_dirty = True
    await env.flush_ownership()
    await env.finish()


# Requests that meet

@cocotb.test()
async def csr_write_with_misses_queued(dut):
    env = await begin(dut, 309, watchdog=80000)
    node = 3
    bench = env.bench
    read = bench.reads[node]
    first_space = env.space(0, S1Mode.SV39, GMode.BARE, asid=2)
    second_space = env.space(0, S1Mode.SV39, GMode.BARE, asid=3)
    vas = [0x3000_0000 + index * KB4 for index in range(6)]
    pages = {}
    for va in vas:
        first_pa, second_pa = env.data(), env.data()
        env.own_page(first_pa, KB4, 0, key=1, uniform=False)
        env.own_page(second_pa, KB4, 0, key=2, uniform=False)
        first_space.map(va, first_pa, PageSize.SIZE_4K, "rw", user=True)
        second_space.map(va, second_pa, PageSize.SIZE_4K, "rw", user=True)
        pages[va] = (first_pa, second_pa)
    await env.select(node, first_space, sum_bit=True)
    await env.flush_ownership()

    # satp and SUM change while misses wait on slow walks
    read.latency = 300
    queued = [submit(env, node, (Access.LOAD, Access.STORE)[index % 2], va + 0x10)
              for index, va in enumerate(vas)]
    await bench.wait_for(lambda: all(request.accept_cycle is not None for request in queued), 200,
                         "the six misses accepted")
    await write_csrs(env, node, [(CsrSelect.SATP, satp_value(S1Mode.SV39, 3,
                                                             second_space.stage1.root_ppn)),
                                 (CsrSelect.MSTATUS, status_word(False, False))])
    switched = bench.cycle
    later = [submit(env, node, (Access.LOAD, Access.STORE)[index % 2], va + 0x20,
                    priv=(Priv.U, Priv.U, Priv.S, Priv.S)[index % 4])
             for index, va in enumerate(vas)]
    await settle(env, queued + later, 8000)
    read.latency = 40
    require(env, all(request.resp_cycle > switched for request in queued),
            "a queued miss was answered before the CSR writes, so none waited across them")
    check_latest(env, queued + later, "misses across a satp and SUM write")
    for request in queued:
        require(env, not request.fault and request.resp["paddr"] >> 12 == pages[
            request.vaddr & ~(KB4 - 1)][0] >> 12, f"queued miss lost its context: {request.describe()}")
    for request in later:
        if request.priv == Priv.U:
            require(env, not request.fault and request.resp["paddr"] >> 12 == pages[
                request.vaddr & ~(KB4 - 1)][1] >> 12, f"user access after the switch: {request.describe()}")
        else:
            require(env, request.fault and request.resp["cause"] in (13, 15),
                    f"supervisor access to a user page with SUM clear: {request.describe()}")

    # MXR set in the middle of a stream of loads to one execute-only page
    xonly = 0x3100_0000
    pa = env.data()
    env.own_page(pa, KB4, 0, key=3, uniform=False)
    second_space.map(xonly, pa, PageSize.SIZE_4K, "x")
    await env.flush_ownership()
    start = bench.cycle + 2
    stream = [submit(env, node, Access.LOAD, xonly + 8 * index, at_cycle=start)
              for index in range(12)]
    await bench.cycles(4)
    event = queue_csrs(env, node, [(CsrSelect.MSTATUS, status_word(False, True))])
    await bench.wait_event(event, 50, "the MXR write")
    written = bench.cycle
    await settle(env, stream)
    check_latest(env, stream, "loads across an MXR write")
    before = [request for request in stream if request.accept_cycle <= written]
    after = [request for request in stream if request.accept_cycle > written]
    require(env, before and after, f"the MXR write at cycle {written} did not fall inside the "
                                   f"stream accepted at {[r.accept_cycle for r in stream]}")
    require(env, all(request.fault for request in before) and not any(r.fault for r in after),
            "loads accepted up to the write must fault and later ones translate: "
            + "; ".join(request.describe() for request in stream))

    # hgatp changes while guest misses wait
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=5, vmid=6)
    empty = env.space(0, S1Mode.BARE, GMode.SV39X4, vmid=7, virt=True)
    guest_vas = [0x4000_0000 + index * KB4 for index in range(4)]
    block = env.data(PageSize.SIZE_2M)
    env.own_page(block, MB2, 0, key=4)
    for index, va in enumerate(guest_vas):
        guest.map(va, block + index * KB4, PageSize.SIZE_4K, "rwx")
    await env.select(node, guest)
    await env.flush_ownership()
    read.latency = 300
    queued = [submit(env, node, (Access.LOAD, Access.STORE)[index % 2], va + 0x10, virt=True)
              for index, va in enumerate(guest_vas)]
    await bench.wait_for(lambda: all(request.accept_cycle is not None for request in queued), 200,
                         "the guest misses accepted")
    await write_csrs(env, node, [(CsrSelect.HGATP, dict(empty.csr_writes())[CsrSelect.HGATP])])
    switched = bench.cycle
    later = [submit(env, node, (Access.LOAD, Access.STORE)[index % 2], va + 0x20, virt=True)
             for index, va in enumerate(guest_vas)]
    await settle(env, queued + later, 8000)
    read.latency = 40
    require(env, all(request.resp_cycle > switched for request in queued),
            "a queued guest miss was answered before the hgatp write")
    check_latest(env, queued + later, "guest misses across an hgatp write")
    require(env, not any(request.fault for request in queued)
            and all(request.fault and request.resp["implicit"] for request in later),
            "queued guest misses must translate and later ones fault on the VS root: "
            + "; ".join(request.describe() for request in queued + later))
    await env.finish()


@cocotb.test()
async def load_store_one_page_one_cycle(dut):
    env = await begin(dut, 310, watchdog=60000)
    node = 0
    bench = env.bench
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=2)
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=3, vmid=4)
    await env.select(node, host)
    await env.select(node, guest)
    va = 0x2800_0000
    pages = []

    def page(space, name, perms="rw", store=Access.STORE, pa=None, **fields):
        nonlocal va
        if pa is None:
            pa = env.data()
            env.own_page(pa, KB4, 0, key=2, uniform=False)
        space.map(va, pa, PageSize.SIZE_4K, perms, **fields)
        if space.virt:
            leaf = space.stage1.host_pte_address(va, 0)
        else:
            leaf = space.stage1.pte_address(va, 0)
        pages.append((name, va, space.virt, store, leaf))
        va += 0x10_0000

    page(host, "writable")
    page(host, "read-only", "r")
    page(host, "D clear", dirty=False)
    page(host, "AMO to a writable page", store=Access.AMO)
    shared = env.data()
    env.own_page(shared, KB4, 12, key=12, state=OwnState.SHARED_READ, uniform=False)
    page(host, "shared-read page of another enclave", pa=shared)
    page(guest, "guest, G-stage D clear", g_fields={"dirty": False})
    page(guest, "guest, VS read-only", "r")
    await env.flush_ownership()

    problems = []
    for name, page_va, virt, store_access, leaf in pages:
        for phase in ("miss", "hit"):
            mark = len(bench.reads[node].log)
            start = bench.cycle + 2
            load = submit(env, node, Access.LOAD, page_va + 0x10, virt=virt, at_cycle=start)
            store = submit(env, node, store_access, page_va + 0x18, virt=virt, at_cycle=start)
            await settle(env, [load, store])
            check_latest(env, [load, store], f"{name}, {phase}")
            if load.accept_cycle != store.accept_cycle:
                problems.append(f"{name} {phase}: accepted in cycles {load.accept_cycle} and "
                                f"{store.accept_cycle}")
            reads = leaf_reads(env, node, leaf, mark)
            if phase == "miss" and reads != 1:
                problems.append(f"{name}: the leaf PTE was read {reads} times for a load and a "
                                f"store that missed together, not once")
            if phase == "hit" and load.latency != 1:
                problems.append(f"{name}: a load hitting in the L1 answered after {load.latency} "
                                f"cycles")
            if phase == "hit" and not store.fault and store.latency != 1:
                problems.append(f"{name}: a store hitting in the L1 answered after "
                                f"{store.latency} cycles")
            dut._log.info("%s %s: load %s; store %s; leaf reads %d", name, phase,
                          "fault" if load.fault else "ok", store.resp["cause"] if store.fault
                          else "ok", reads)
    require(env, not problems, "; ".join(problems))

    # A load and a store to a user page in the cycle of a SUM write keep the old SUM
    user_pa = env.data()
    env.own_page(user_pa, KB4, 0, key=2, uniform=False)
    host.map(va, user_pa, PageSize.SIZE_4K, "rw", user=True)
    await env.flush_ownership()
    start = bench.cycle + 2
    pair = [submit(env, node, Access.LOAD, va + 0x10, at_cycle=start),
            submit(env, node, Access.STORE, va + 0x18, at_cycle=start)]
    await bench.cycles(1)
    event = queue_csrs(env, node, [(CsrSelect.MSTATUS, status_word(True, False))])
    written = await bench.wait_event(event, 50, "the SUM write")
    following = [submit(env, node, Access.LOAD, va + 0x20), submit(env, node, Access.STORE,
                                                                   va + 0x28)]
    await settle(env, pair + following)
    check_latest(env, pair + following, "a load and a store beside a SUM write")
    require(env, all(request.accept_cycle == written for request in pair),
            f"the pair was not accepted in the cycle of the SUM write ({written}): "
            + "; ".join(request.describe() for request in pair))
    require(env, all(request.fault for request in pair) and not any(r.fault for r in following),
            "the pair must see SUM clear and the next requests SUM set: "
            + "; ".join(request.describe() for request in pair + following))
    await env.finish()


# Ownership denials of page-table pages in the log

@cocotb.test()
async def table_page_denial_records(dut):
    env = await begin(dut, 311, watchdog=60000)
    node = 1
    bench = env.bench
    monitor = bench.monitors[node]
    await monitor.write(regs.LOG_BASE_LO, LOG_BASE & 0xFFFFFFE0)
    await monitor.write(regs.LOG_BASE_HI, LOG_BASE >> 32)
    await monitor.write(regs.LOG_SIZE, 16)
    host = env.space(0, S1Mode.SV39, GMode.BARE, asid=2)
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=3, vmid=4)
    await env.select(node, host)
    await env.select(node, guest)

    # A stage-1 leaf table owned by enclave 12, a G-stage leaf table owned by enclave 13
    cases = []
    block = env.data(PageSize.SIZE_2M)
    env.own_page(block, MB2, 0, key=3)
    va = 0x6000_0000
    host.map(va, block, PageSize.SIZE_4K, "rwx")
    table = host.stage1.pte_address(va, 0) & ~(KB4 - 1)
    env.set_own_entry(table, owned_by(12, key=12))
    cases.append((va, False, table, 12, 1 << 22))
    va = 0x6100_0000
    gpa = 0x9000_0000
    guest.map(va, block + KB4, PageSize.SIZE_4K, "rwx", gpa=gpa)
    table = guest.gstage.pte_address(gpa, 0) & ~(KB4 - 1)
    env.set_own_entry(table, owned_by(13, key=13))
    cases.append((va, True, table, 13, 1 << 22 | 1 << 23))

    writes_before = len(bench.memory.writes)
    for index, (target, virt, table, owner, kind_bits) in enumerate(cases):
        outcome = predict(env, node, target + 0x20, Access.LOAD, virt=virt)
        require(env, outcome.fault == FaultKind.ACCESS, f"case {index} gives "
                                                        f"{outcome.describe()} in the model")
        requests = await batch(env, node, [(Access.LOAD, target + 0x20, {"virt": virt})])
        check_latest(env, requests, f"table page owned by enclave {owner}")

    def records():
        beats = [item for item in bench.memory.writes[writes_before:] if item[0] == node]
        return sorted({address & ~31 for _, _, address, _ in beats})

    await bench.wait_for(lambda: len(records()) >= len(cases), 2000, "a record for each denial")
    await bench.cycles(20)
    require(env, records() == [LOG_BASE + 32 * index for index in range(len(cases))],
            f"records written at {[hex(address) for address in records()]}")
    head = await monitor.read(regs.LOG_HEAD)
    require(env, head == len(cases), f"LOG_HEAD {head} after {len(cases)} denials")
    problems = []
    for index, (target, virt, table, owner, kind_bits) in enumerate(cases):
        address = LOG_BASE + 32 * index
        words = [bench.memory.read64(address + 8 * word) for word in range(4)]
        info = owner << 8 | 1 << 16 | int(OwnState.PRIVATE) << 17 | int(Access.LOAD) << 20 \
            | kind_bits | node << 24
        if words[0] != info or words[1] != target + 0x20 or words[3] >> 12 != table >> 12:
            problems.append(f"record {index} reads {[hex(word) for word in words]}, expected "
                            f"info {info:#x}, virtual address {target + 0x20:#x} and the table "
                            f"page {table:#x}")
    require(env, not problems, "; ".join(problems))
    await env.finish()


# MXR and the implicit G-stage read of a VS table page

@cocotb.test()
async def mxr_implicit_table_read(dut):
    env = await begin(dut, 312, watchdog=80000)
    node = 2
    guest = env.space(0, S1Mode.SV39, GMode.SV39X4, asid=7, vmid=9)
    await env.select(node, guest)
    windows = {"va": 0x5000_0000}

    def fresh(table_perms=None, perms="rwx", g_perms="rwx"):
        """A data page in a 2 MiB window of its own, so that its VS leaf table page is its own."""
        va = windows["va"]
        windows["va"] += MB2
        pa = env.data()
        env.own_page(pa, KB4, 0, key=7, uniform=False)
        guest.map(va, pa, PageSize.SIZE_4K, perms, g_perms=g_perms)
        entry = guest.stage1.pte_address(va, 0)
        if table_perms is not None:
            table = entry & ~(KB4 - 1)
            host = guest.stage1.space.backing[table]
            guest.gstage.set_pte(table, 0, leaf_pte(host, table_perms, user=True))
        return va + 0x48, entry

    def expect(va, access, kind, implicit=False, gpa=None, name=""):
        outcome = predict(env, node, va, access, virt=True)
        good = outcome.fault == kind and outcome.implicit == implicit
        if gpa is not None:
            good = good and outcome.gpa == gpa
        require(env, good, f"case '{name}' {access.name} gives {outcome.describe()} in the model")
        return (access, va, {"virt": True, "note": name})

    tally = Counter()
    for m_mxr, vs_mxr in ((True, True), (True, False), (False, True)):
        setting = f"mstatus.MXR {int(m_mxr)} vsstatus.MXR {int(vs_mxr)}"
        await write_csrs(env, node, [(CsrSelect.VSSTATUS, status_word(False, vs_mxr)),
                                     (CsrSelect.MSTATUS, status_word(False, m_mxr))])
        items = []

        # VS leaf table page behind an execute-only G-stage leaf
        va, entry = fresh("x")
        for access in (Access.LOAD, Access.STORE, Access.EXEC):
            items.append(expect(va, access, FaultKind.GUEST_PAGE, True, entry,
                                f"execute-only table page, {setting}"))

        # Control with a readable G-stage leaf
        va, _ = fresh("rx")
        for access in (Access.LOAD, Access.STORE, Access.EXEC):
            items.append(expect(va, access, FaultKind.NONE, name=f"readable table page, {setting}"))

        # Explicit load from an execute-only page at both stages
        va, _ = fresh(perms="x", g_perms="x")
        kind, gpa = FaultKind.NONE, None
        if not m_mxr:
            kind, gpa = FaultKind.GUEST_PAGE, guest.stage1.lookup(va)
        items.append(expect(va, Access.LOAD, kind, gpa=gpa,
                            name=f"execute-only data page, {setting}"))

        requests = await batch(env, node, items)
        tally += check_latest(env, requests, setting)
    dut._log.info("MXR outcomes %s", dict(tally))
    require(env, tally["NONE"] == 11 and tally["GUEST_PAGE"] == 10,
            f"the cases gave {dict(tally)}")
    await env.finish()


# Addresses in the violation-log record

@cocotb.test()
async def log_record_addresses(dut):
    env = await begin(dut, 313, watchdog=60000)
    node = 3
    bench = env.bench
    monitor = bench.monitors[node]
    await monitor.write(regs.LOG_BASE_LO, LOG_BASE & 0xFFFFFFE0)
    await monitor.write(regs.LOG_BASE_HI, LOG_BASE >> 32)
    await monitor.write(regs.LOG_SIZE, 16)
    stranger = owned_by(12, key=12)
    cases = []

    def space(virt, index):
        g_mode = GMode.SV39X4 if virt else GMode.BARE
        return env.space(0, S1Mode.SV39, g_mode, asid=20 + index, vmid=20 + index, virt=virt)

    def page(owner=0):
        pa = env.data()
        env.own_page(pa, KB4, owner, key=owner, uniform=False)
        return pa

    # Data page, V=1 and V=0. With V=0 there is no guest physical address to compare.
    guest = space(True, 0)
    pa = page(12)
    va, gpa = 0x6000_0000, 0xA000_0000
    guest.map(va, pa, PageSize.SIZE_4K, "rwx", gpa=gpa)
    cases.append(("data page, V=1", guest, va + 0x28, "own", gpa + 0x28, pa))
    host = space(False, 1)
    pa = page(12)
    va = 0x6100_0000
    host.map(va, pa, PageSize.SIZE_4K, "rwx")
    cases.append(("data page, V=0", host, va + 0x30, "own", None, pa))

    # Stage-1 leaf table page, V=0 and V=1: the PTE's guest physical address, at an index
    # that differs from the access's page offset
    host = space(False, 2)
    va = 0x6200_3000
    host.map(va, page(), PageSize.SIZE_4K, "rwx")
    entry = host.stage1.pte_address(va, 0)
    env.set_own_entry(entry & ~(KB4 - 1), stranger)
    cases.append(("stage-1 table page, V=0", host, va + 0x38, "s1", entry, entry))
    guest = space(True, 3)
    va = 0x6300_9000
    guest.map(va, page(), PageSize.SIZE_4K, "rwx", gpa=0xA020_0000)
    entry = guest.stage1.pte_address(va, 0)
    backing = guest.stage1.host_pte_address(va, 0)
    env.set_own_entry(backing & ~(KB4 - 1), stranger)
    cases.append(("stage-1 table page, V=1", guest, va + 0x40, "s1", entry, backing))

    # G-stage leaf table page of the walk of the stage-1 root, and of the final translation
    guest = space(True, 4)
    va = 0x6400_0000
    guest.map(va, page(), PageSize.SIZE_4K, "rwx", gpa=0xA040_0000)
    root_entry = guest.stage1.pte_address(va, 2)
    table = guest.gstage.pte_address(root_entry, 0) & ~(KB4 - 1)
    env.set_own_entry(table, stranger)
    cases.append(("G-stage table page, stage-1 root walk", guest, va + 0x48, "g", root_entry,
                  table))
    guest = space(True, 5)
    va, gpa = 0x6500_0000, 0xB000_0000
    guest.map(va, page(), PageSize.SIZE_4K, "rwx", gpa=gpa)
    table = guest.gstage.pte_address(gpa, 0) & ~(KB4 - 1)
    env.set_own_entry(table, stranger)
    cases.append(("G-stage table page, final translation", guest, va + 0x50, "g", gpa + 0x50,
                  table))

    writes_before = len(bench.memory.writes)
    for name, where, target, stage, _, _ in cases:
        await env.select(node, where)
        outcome = predict(env, node, target, Access.LOAD, virt=where.virt)
        require(env, outcome.fault == FaultKind.ACCESS and outcome.stage == stage,
                f"case '{name}' gives {outcome.describe()} in the model")
        requests = await batch(env, node, [(Access.LOAD, target, {"virt": where.virt,
                                                                  "note": name})])
        check_latest(env, requests, name)

    def records():
        beats = [item for item in bench.memory.writes[writes_before:] if item[0] == node]
        return sorted({address & ~31 for _, _, address, _ in beats})

    await bench.wait_for(lambda: len(records()) >= len(cases), 2000, "a record for each denial")
    await bench.cycles(20)
    require(env, records() == [LOG_BASE + 32 * index for index in range(len(cases))],
            f"records written at {[hex(address) for address in records()]}")
    problems = []
    for index, (name, _, target, _, gpa, pa) in enumerate(cases):
        words = [bench.memory.read64(LOG_BASE + 32 * index + 8 * word) for word in range(4)]
        if words[1] != target:
            problems.append(f"{name}: word 1 {words[1]:#x}, expected {target:#x}")
        if gpa is not None and words[2] != gpa:
            problems.append(f"{name}: word 2 {words[2]:#x}, expected {gpa:#x}")
        if words[3] >> 12 != pa >> 12:
            problems.append(f"{name}: word 3 {words[3]:#x}, expected the page {pa & ~0xFFF:#x}")
    require(env, not problems, "; ".join(problems))
    await env.finish()


# Miss slots while the miss queue stays full

# The L1 TLBs hold 4 and 8 miss slots, the miss queue 8 entries and the walker pool 4 walkers.
STARVE_ITLB_SLOTS = 4
STARVE_DTLB_SLOTS = 8
STARVE_WALKERS = 4
STARVE_LATENCY = 100
# Cycles of one warm walk of this test besides its memory read: L1 miss, L2 lookup, queue,
# walk-cache lookup, cached ownership checks of the table and data pages, fill and answer.
# The test measures a lone walk first and fails if it takes longer.
STARVE_OVERHEAD = 32
PORT_NAMES = ("fetch", "load", "store")


def starvation_bound():
    """Worst wait of one access when the slots are served fairly.

    The other eleven slots of the two L1 TLBs can each put a walk ahead of an access twice,
    once with the request that they hold when it arrives and once with their next one. That
    gives 22 walks ahead of it and its own. Every walk of the test holds a walker for one
    memory read and the overhead, and the walkers run four at a time.
    """
    others = STARVE_ITLB_SLOTS + STARVE_DTLB_SLOTS - 1
    walks = 2 * others + 1
    rounds = -(-walks // STARVE_WALKERS)
    return rounds * (STARVE_LATENCY + STARVE_OVERHEAD)


@cocotb.test()
async def miss_slots_full_queue_latency(dut):
    env = await begin(dut, 320, watchdog=200000)
    node = 0
    bench = env.bench
    bench.reads[node].latency = STARVE_LATENCY
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=9)
    await env.select(node, space)

    # Distinct 4 KiB pages, one 2 MiB region of each stream, so that only leaf PTEs are read
    streams = {Access.LOAD: 400, Access.STORE: 400, Access.EXEC: 160}
    vas = {}
    for index, (access, count) in enumerate(streams.items()):
        block = env.data(PageSize.SIZE_2M)
        env.own_page(block, MB2, 0, key=9)
        base = 0x7000_0000 + index * MB2
        vas[access] = []
        for page in range(count + 2):
            space.map(base + page * KB4, block + page * KB4, PageSize.SIZE_4K, "rwx")
            vas[access].append(base + page * KB4 + 8 * int(access))
    await env.flush_ownership()

    # Cold walks load the upper levels into the walk cache, then one warm walk runs alone
    for access in streams:
        check_latest(env, await batch(env, node, [(access, vas[access][0], {})]), "cold walk")
    lone = await batch(env, node, [(Access.LOAD, vas[Access.LOAD][1], {})])
    check_latest(env, lone, "lone warm walk")
    lone_latency = lone[0].latency
    dut._log.info("lone warm walk answered after %d cycles", lone_latency)
    require(env, lone_latency <= STARVE_LATENCY + STARVE_OVERHEAD,
            f"a lone warm walk took {lone_latency} cycles, more than the {STARVE_LATENCY} + "
            f"{STARVE_OVERHEAD} that the bound assumes")

    # The miss queue holds eight walks. Eight distinct pages waiting for walks fill it,
    # unless one of them is still on its way to it, which takes a few cycles
    full_cycles = []

    def watch(cycle):
        waiting = {request.vaddr >> 12 for port in bench.cores[node].ports
                   for request in port.outstanding.values()}
        if len(waiting) >= 8:
            full_cycles.append(cycle)

    bench.sample_hooks.append(watch)
    start = bench.cycle + 2
    requests = [submit(env, node, access, va, at_cycle=start)
                for access in streams for va in vas[access][2:]]
    await settle(env, requests, limit=150000)
    end = max(request.resp_cycle for request in requests)
    bench.sample_hooks.remove(watch)
    check_latest(env, requests, "stream under a full miss queue")

    bound = starvation_bound()
    worst = max(requests, key=lambda request: request.latency)
    by_port = {}
    for request in requests:
        by_port[request.port] = max(by_port.get(request.port, 0), request.latency)
    over = [request for request in requests if request.latency > bound]
    last_accept = max(request.accept_cycle for request in requests if request.port == worst.port)
    full_share = len([cycle for cycle in full_cycles if start <= cycle <= end]) / (end - start)
    dut._log.info("%d accesses in %d cycles, miss queue full in %.0f%% of them, worst latency "
                  "by port %s", len(requests), end - start, 100 * full_share, by_port)
    env.measure("miss_slot_worst_latency_full_queue", worst.latency, bound)
    for port, latency in sorted(by_port.items()):
        env.measure(f"miss_slot_worst_latency_full_queue_{PORT_NAMES[port]}", latency, bound)
    require(env, full_share >= 0.5,
            f"the miss queue was full in only {100 * full_share:.0f}% of the stream's cycles, "
            f"so the stream did not load it")
    slow = {PORT_NAMES[port]: latency for port, latency in sorted(by_port.items())
            if latency > bound}
    require(env, not over,
            f"{len(over)} of {len(requests)} accesses waited longer than {bound} cycles, the "
            f"longest {worst.latency} cycles: {worst.describe()}; its port took its last request "
            f"in cycle {last_accept}; worst latency over the bound by port {slow}")
    await env.finish()


# Writes through the data TLB's second fill port. This bench runs in four states, where
# a read past the end of a fill port's choices shows as unknown values.

async def translated_now(env, node, port, va):
    request = await env.access(node, port, va)
    require(env, not request.fault, f"expected a translation: {request.describe()}")
    return request


@cocotb.test()
async def dtlb_second_fill_port(dut):
    # Ownership checking is off, so that every walk reads only its leaf PTE and takes a
    # fixed time
    env = await begin(dut, 163, watchdog=80000, own=False)
    node = 3
    bench = env.bench
    core = bench.cores[node]
    space = env.space(0, S1Mode.SV39, GMode.BARE, asid=41)
    vas = [0xF400_0000 + index * KB4 for index in range(64)]
    for va in vas:
        space.map(va, env.data(), PageSize.SIZE_4K, "rwx")
    await env.select(node, space)
    await translated_now(env, node, LOAD, vas[-2])
    walk = (await translated_now(env, node, LOAD, vas[-1])).latency
    await bench.drain()
    next_va = iter(vas[:-2])
    problems = []

    # A page walked through the instruction TLB is in the L2 but not in the data TLB
    async def in_l2_only(va):
        await translated_now(env, node, FETCH, va)
        await bench.drain()

    async def hits_afterwards(name, pages):
        for port, va in pages:
            again = await translated_now(env, node, port, va + 0x30)
            if again.latency != 1:
                problems.append(f"{name}: {va:#x} did not hit in the L1 afterwards: {again.describe()}")

    # Load and store miss in one cycle and both hit in the L2, so both lanes answer the
    # data TLB in one answer cycle and each writes through its own port
    for round_number in range(3):
        load_va, store_va = next(next_va), next(next_va)
        await in_l2_only(load_va)
        await in_l2_only(store_va)
        mark = len(bench.reads[node].log)
        start = bench.cycle + 2
        pair = [core.load(load_va + 0x10, at_cycle=start), core.store(store_va + 0x10, at_cycle=start)]
        await settle(env, pair)
        name = f"round {round_number}, load and store L2 hits in one cycle"
        if len(bench.reads[node].log) != mark:
            problems.append(f"{name}: memory was read, so the misses did not both hit the L2")
        await hits_afterwards(name, [(LOAD, load_va), (STORE, store_va), (LOAD, store_va),
                                     (STORE, load_va)])
        await bench.drain()

    # A store's L2 hit answered beside a load's walk fill, which waits a cycle in its
    # holding register and then takes the port that the lane leaves free. The store is
    # sent at every offset around the walk's answer, so one of them meets the fill.
    for offset in range(walk - 4, walk + 3):
        walk_va, hit_va = next(next_va), next(next_va)
        await in_l2_only(hit_va)
        start = bench.cycle + 2
        walked = core.load(walk_va + 0x10, at_cycle=start)
        beside = core.store(hit_va + 0x10, at_cycle=start + offset)
        await settle(env, [walked, beside])
        name = f"store L2 hit sent {offset} cycles after a load walk"
        await hits_afterwards(name, [(LOAD, walk_va), (STORE, hit_va), (STORE, walk_va),
                                     (LOAD, hit_va)])
        await bench.drain()
    require(env, not problems, "; ".join(problems))
    await env.finish()
