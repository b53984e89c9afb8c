"""Random walk cases in the case-file format, drawn from a fixed seed."""

import random

COMBINATIONS = [(False, "bare", "bare"), (False, "sv39", "bare"), (False, "sv48", "bare")] + [
    (True, stage1, gstage) for stage1 in ("bare", "sv39", "sv48")
    for gstage in ("bare", "sv39x4", "sv48x4")]
SIZE_BYTES = {"4K": 1 << 12, "64K": 1 << 16, "2M": 1 << 21}
PERMS = ("r", "rw", "x", "rx", "rwx", "rwx", "rwx")
ACCESSES = ("load", "load", "store", "amo", "exec")
SLOT = 1 << 21

# Data pages lie in 2 MiB slots above the tables and below the top of DRAM
DATA_SLOTS = (0x9000_0000, 256)
VA_TOP = {"sv39": 1 << 38, "sv48": 1 << 47}
GPA_SLOTS = {"sv39x4": (0x2_0000_0000, 1 << 41), "sv48x4": (0x2_0000_0000, 1 << 50)}


def _hex(value):
    return hex(value)


def _slot(rng, used, low, high):
    while True:
        slot = rng.randrange(low // SLOT, high // SLOT) * SLOT
        if slot not in used:
            used.add(slot)
            return slot


def _canonical(va, stage1):
    width = {"sv39": 39, "sv48": 48}[stage1]
    if va >> (width - 1) & 1:
        va |= ((1 << 64) - 1) & ~((1 << width) - 1)
    return va


def random_case(rng, number, virt, stage1, gstage, regions):
    """One case of several regions, each a stage-1 leaf over G-stage leaves, with accesses."""
    maps, accesses = [], []
    used_va, used_gpa, used_pa = set(), set(), set()
    for _ in range(regions):
        pa_slot = _slot(rng, used_pa, DATA_SLOTS[0], DATA_SLOTS[0] + DATA_SLOTS[1] * SLOT)
        s1_size = rng.choice(list(SIZE_BYTES))
        g_size = rng.choice(list(SIZE_BYTES))
        if gstage != "bare":
            gpa_slot = _slot(rng, used_gpa, *GPA_SLOTS[gstage])
        else:
            gpa_slot = pa_slot
        if stage1 != "bare":
            va_slot = _slot(rng, used_va, SLOT, VA_TOP[stage1] * 2)
            va = _canonical(va_slot, stage1)
            offset = rng.randrange(0, SLOT // SIZE_BYTES[s1_size]) * SIZE_BYTES[s1_size]
            s1_span = SIZE_BYTES[s1_size]
            maps.append(dict(stage="s1", va=_hex(va + offset if s1_size != "2M" else va),
                             pa=_hex(gpa_slot + (offset if s1_size != "2M" else 0)),
                             size=s1_size, perms=rng.choice(PERMS),
                             user=int(rng.random() < 0.5), a=int(rng.random() < 0.9),
                             d=int(rng.random() < 0.8)))
            base_va = va + (offset if s1_size != "2M" else 0)
            base_gpa = gpa_slot + (offset if s1_size != "2M" else 0)
        else:
            s1_span = SIZE_BYTES["2M"]
            base_va = base_gpa = gpa_slot
        probes = [rng.randrange(0, s1_span // 8) * 8 for _ in range(3)]
        if gstage != "bare":
            g_span = SIZE_BYTES[g_size]
            for probe in probes:
                if rng.random() < 0.1:
                    continue
                gpa_page = (base_gpa + probe) & ~(g_span - 1)
                entry = dict(stage="g", va=_hex(gpa_page),
                             pa=_hex(pa_slot + (gpa_page - gpa_slot)), size=g_size,
                             perms=rng.choice(PERMS), user=int(rng.random() < 0.9),
                             a=int(rng.random() < 0.9), d=int(rng.random() < 0.8))
                if entry not in maps:
                    maps.append(entry)
        for probe in probes:
            access = rng.choice(ACCESSES)
            csr = {}
            if rng.random() < 0.3:
                csr["vsum" if virt else "sum"] = 1
            if rng.random() < 0.2:
                csr["mxr"] = 1
            if virt and rng.random() < 0.2:
                csr["vmxr"] = 1
            spec = dict(va=_hex(base_va + probe), access=access, priv=rng.choice("SU"))
            if csr:
                spec["csr"] = csr
            accesses.append(spec)
    prefix = "V " if virt else ""
    return dict(name=f"{prefix}{stage1} over {gstage} {number}", virt=int(virt), stage1=stage1,
                gstage=gstage, maps=maps, accesses=accesses)


def random_cases(seed, rounds=1, regions=6):
    rng = random.Random(seed)
    cases = []
    for number in range(rounds):
        for virt, stage1, gstage in COMBINATIONS:
            case = random_case(rng, number, virt, stage1, gstage, regions)
            case["name"] = f"random-{seed}/{case['name']}"
            cases.append(case)
    return cases
