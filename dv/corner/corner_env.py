"""Request batches and checks against the model's latest outcome, for the corner tests."""

import sys
from collections import Counter
from pathlib import Path

TOP_BENCH = Path(__file__).resolve().parent.parent / "top"
if str(TOP_BENCH) not in sys.path:
    sys.path.insert(0, str(TOP_BENCH))

from model import Access, CsrSelect, FaultKind, Priv, translate  # noqa: E402
from model import Request as ModelRequest  # noqa: E402

from tb_env import Env  # noqa: E402

FETCH, LOAD, STORE = 0, 1, 2
KB4 = 1 << 12
KB64 = 1 << 16
MB2 = 1 << 21
GB1 = 1 << 30
PORT_OF = {Access.LOAD: LOAD, Access.STORE: STORE, Access.AMO: STORE, Access.EXEC: FETCH}
SUM_BIT = 1 << 18
MXR_BIT = 1 << 19
PBMTE_BIT = 1 << 62


async def begin(dut, seed, watchdog=60000, own=True):
    env = Env(dut, seed=seed, name=dut._name)
    await env.start(watchdog, own=own)
    return env


def require(env, condition, message):
    if not condition:
        env.bench.fail(message)


def status_word(sum_bit=False, mxr=False):
    return (SUM_BIT if sum_bit else 0) | (MXR_BIT if mxr else 0)


def envcfg_word(pbmte):
    return PBMTE_BIT if pbmte else 0


def queue_csrs(env, node, writes):
    """Queue context CSR writes, one a cycle from the next cycle on; returns the last event."""
    core = env.bench.cores[node]
    event = None
    for select, data in writes:
        event = core.write_csr(CsrSelect(select), data)
    return event


async def write_csrs(env, node, writes):
    event = queue_csrs(env, node, writes)
    await env.bench.wait_event(event, 100, f"context CSR writes of node {node}")
    await env.bench.cycles(1)


def submit(env, node, access, va, priv=Priv.S, virt=False, hlvx=False, at_cycle=None, note=""):
    """Queue one request on the port that carries its access type."""
    access = Access(access)
    core = env.bench.cores[node]
    return core.request(PORT_OF[access], va, priv=int(priv), virt=int(virt), access=int(access),
                        hlvx=int(hlvx), at_cycle=at_cycle, note=note)


async def settle(env, requests, limit=8000):
    for request in requests:
        await env.bench.wait_request(request, limit)
    return requests


async def batch(env, node, items, limit=8000):
    """Submit (access, va, options) items together and wait for every answer."""
    if env.own_dirty:
        await env.flush_ownership()
    requests = [submit(env, node, access, va, **options) for access, va, options in items]
    return await settle(env, requests, limit)


def predict(env, node, va, access, virt=False, priv=Priv.S, hlvx=False):
    """Outcome of a request under the instance's CSRs and memory as they stand now."""
    ctx = env.model.context(node, virt, priv)
    return translate(env.memory, ctx, ModelRequest(va, Access(access), bool(hlvx)),
                     env.model.own_config(node))


def latest(env, request):
    """Outcome of an answered request under its own context and the memory as it stands now."""
    ctx = request.model_port.ctx
    query = ModelRequest(request.vaddr, Access(request.access), bool(request.hlvx))
    return translate(env.memory, ctx, query, env.model.own_config(request.node))


def mismatch(request, result):
    """None when the response carries exactly the outcome, else what differs."""
    resp = request.resp
    if result.ok:
        if resp["fault"]:
            return f"faulted with cause {resp['cause']}"
        seen = (resp["paddr"], resp["key"], resp["pbmt"], resp["tag_enclave"])
        wanted = (result.paddr, result.key, int(result.pbmt), result.owner)
        if seen != wanted:
            return (f"pa/key/pbmt/owner {seen[0]:#x}/{seen[1]}/{seen[2]}/{seen[3]}, expected "
                    f"{wanted[0]:#x}/{wanted[1]}/{wanted[2]}/{wanted[3]}")
        return None
    if not resp["fault"]:
        return f"translated to {resp['paddr']:#x}"
    if resp["cause"] != result.cause:
        return f"cause {resp['cause']}, expected {result.cause}"
    if resp["tval"] != request.vaddr:
        return f"tval {resp['tval']:#x}"
    guest = result.fault == FaultKind.GUEST_PAGE
    if bool(resp["gpa_valid"]) != guest:
        return f"gpa_valid {resp['gpa_valid']}"
    if guest and (resp["gpa"] != result.gpa or bool(resp["implicit"]) != result.implicit):
        return (f"gpa {resp['gpa']:#x} implicit {resp['implicit']}, expected {result.gpa:#x} "
                f"implicit {int(result.implicit)}")
    return None


def check_latest(env, requests, what):
    """Every response must give the outcome of the latest tables; returns a tally of kinds."""
    tally = Counter()
    problems = []
    for request in requests:
        result = latest(env, request)
        problem = mismatch(request, result)
        if problem:
            problems.append(f"{request.describe()}: {problem} (model: {result.describe()})")
        tally[result.fault.name] += 1
    if problems:
        env.bench.fail(f"{what}: {len(problems)} of {len(requests)} responses differ from the "
                       f"model, first " + "; ".join(problems[:3]))
    return tally


def leaf_reads(env, node, address, since):
    """Reads of the PTE word at address by an instance since a log mark."""
    return sum(1 for item in env.bench.reads[node].log[since:] if item["addr"] & ~7 == address & ~7)
