"""Monitor port, ring watcher and shootdown routines on top of the four-instance environment."""

import sys
from collections import deque
from pathlib import Path

TOP_BENCH = Path(__file__).resolve().parent.parent / "top"
if str(TOP_BENCH) not in sys.path:
    sys.path.insert(0, str(TOP_BENCH))

from cocotb.triggers import Event  # noqa: E402

from model import Access, PageSize, Priv, translate  # noqa: E402
from model import Request as ModelRequest  # noqa: E402

import tb_regs as regs  # noqa: E402
from tb_bench import as_int  # noqa: E402
from tb_env import Env  # noqa: E402
from tb_types import (CONTROL_RETIRE, CONTROL_WIDTH, EPOCH_TAG, NODES, RING_ACK,  # noqa: E402
                      RING_ANNOUNCE, RING_COMMAND, RING_MSG)

KB4 = 1 << 12
MB2 = 1 << 21
FETCH, LOAD, STORE = 0, 1, 2
PORT_ACCESS = (Access.EXEC, Access.LOAD, Access.STORE)
RING_KIND_NAMES = {RING_COMMAND: "command", RING_ACK: "ack", RING_ANNOUNCE: "announce"}


def upstream(node):
    """Instance whose ring output feeds this one."""
    return (node + NODES - 1) % NODES


def describe_message(message):
    kind = RING_KIND_NAMES.get(message["kind"], str(message["kind"]))
    return (f"{kind} initiator {message['initiator']} responder {message['responder']} "
            f"seq {message['seq']} enclave {message['enclave']}")


class ApbPort:
    """APB4 requester of one monitor port, stepped by the bench's cycle loop.

    A transfer takes its setup phase in the cycle it starts and its access phase
    from the next cycle, so back-to-back transfers complete every second cycle.
    """

    OUTPUTS = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot")

    def __init__(self, bench, node):
        self.bench = bench
        self.node = node
        dut = bench.dut
        self.outputs = {name: getattr(dut, f"apb{node}_{name}") for name in self.OUTPUTS}
        self.pready = getattr(dut, f"apb{node}_pready")
        self.pslverr = getattr(dut, f"apb{node}_pslverr")
        self.prdata = getattr(dut, f"apb{node}_prdata")
        self.queue = deque()
        self.current = None
        self.phase = "idle"
        self.driven = {}
        self._set(psel=0, penable=0, pwrite=0, paddr=0, pwdata=0, pstrb=0, pprot=0)

    def _set(self, **values):
        for name, value in values.items():
            if self.driven.get(name) != value:
                self.outputs[name].value = value
                self.driven[name] = value

    def issue(self, write, addr, data=0, expect_error=False, strb=-1, prot=0, at_cycle=None):
        """Queue one transfer; expect_error None accepts either answer."""
        operation = {"write": bool(write), "addr": addr, "wdata": data & 0xFFFFFFFF if write else 0,
                     "expect_error": expect_error, "strb": 0xF if strb == -1 else strb,
                     "prot": prot, "at_cycle": at_cycle, "event": Event(),
                     "issue_cycle": self.bench.cycle, "setup_cycle": None, "cycle": None,
                     "error": None, "data": None, "aborted": False}
        self.queue.append(operation)
        return operation

    def drive(self, cycle):
        if self.phase == "setup":
            self._set(penable=1)
            self.phase = "access"
            return
        if self.phase == "access":
            return
        head = self.queue[0] if self.queue else None
        if head is not None and (head["at_cycle"] is None or head["at_cycle"] <= cycle):
            operation = self.queue.popleft()
            operation["setup_cycle"] = cycle
            self.current = operation
            self.phase = "setup"
            write = operation["write"]
            self._set(psel=1, penable=0, pwrite=int(write), paddr=operation["addr"],
                      pwdata=operation["wdata"], pstrb=operation["strb"] if write else 0,
                      pprot=operation["prot"])
        else:
            self._set(psel=0, penable=0)

    def sample(self, cycle):
        if self.phase != "access":
            return
        ready = as_int(self.pready.value)
        if ready is None:
            self.bench.fail(f"node {self.node}: PREADY unknown in an access phase (cycle {cycle})")
        if not ready:
            return
        operation = self.current
        self.current = None
        self.phase = "idle"
        operation["cycle"] = cycle
        operation["error"] = as_int(self.pslverr.value)
        if operation["error"] is None:
            self.bench.fail(f"node {self.node}: PSLVERR unknown when PREADY is high (cycle {cycle})")
        if not operation["write"]:
            operation["data"] = as_int(self.prdata.value)
            if operation["data"] is None and not operation["error"]:
                self.bench.fail(f"node {self.node}: PRDATA of {operation['addr']:#05x} has unknown "
                                f"bits (cycle {cycle})")
        operation["wait_states"] = cycle - operation["setup_cycle"] - 1
        bump = operation["write"] and operation["addr"] == regs.EPOCH_BUMP
        if operation["wait_states"] and not bump:
            self.bench.fail(
                f"node {self.node}: APB {'write' if operation['write'] else 'read'} of "
                f"{operation['addr']:#05x} took {operation['wait_states']} wait states, and only "
                f"EPOCH_BUMP may insert any (cycle {cycle})")
        for hook in self.bench.apb_hooks:
            hook(self.node, operation)
        expect = operation["expect_error"]
        if expect is not None and operation["error"] != int(expect):
            self.bench.fail(
                f"node {self.node}: APB {'write' if operation['write'] else 'read'} of "
                f"{operation['addr']:#05x} answered PSLVERR={operation['error']}, expected "
                f"{int(expect)} (cycle {cycle})")
        operation["event"].set()

    def abort(self):
        """The instance went into reset in the middle of a transfer."""
        if self.current is not None:
            self.current["aborted"] = True
            self.current["event"].set()
            self.current = None
            self.phase = "idle"

    async def wait(self, operation, limit=3000):
        what = f"node {self.node} APB {'write' if operation['write'] else 'read'} of {operation['addr']:#x}"
        await self.bench.wait_event(operation["event"], limit, what)
        return operation

    async def finished(self, operation, limit):
        """True once the transfer completes; after limit cycles it is withdrawn and False returned."""
        for _ in range(limit):
            if operation["event"].is_set():
                return not operation["aborted"]
            await self.bench.cycles(1)
        if self.current is operation:
            self.abort()
        elif operation in self.queue:
            self.queue.remove(operation)
        return False

    async def write(self, addr, data, expect_error=False, strb=-1, prot=0, at_cycle=None,
                    limit=3000):
        return await self.wait(self.issue(True, addr, data, expect_error, strb, prot, at_cycle), limit)

    async def read_transfer(self, addr, expect_error=False, at_cycle=None, prot=0, limit=3000):
        return await self.wait(self.issue(False, addr, 0, expect_error, -1, prot, at_cycle), limit)

    async def read(self, addr, expect_error=False, at_cycle=None, prot=0):
        return (await self.read_transfer(addr, expect_error, at_cycle, prot))["data"]


class RingWatch:
    """Every non-empty ring slot, and the rule that a node in reset or quiesce sends nothing."""

    def __init__(self, bench):
        self.bench = bench
        self.handle = bench.dut.tb_ring_o
        self.messages = []

    def sample(self, cycle):
        value = as_int(self.handle.value)
        text = None if value is not None else str(self.handle.value)
        width = RING_MSG.width
        for node in range(NODES):
            if value is not None:
                word = (value >> (node * width)) & ((1 << width) - 1)
            else:
                piece = text[len(text) - (node + 1) * width:len(text) - node * width]
                if any(char not in "01" for char in piece):
                    if cycle > 2:
                        self.bench.fail(f"node {node}: ring output has unknown bits {piece} "
                                        f"(cycle {cycle})")
                    continue
                word = int(piece, 2)
            message = RING_MSG.unpack(word)
            if not message["kind"]:
                continue
            self.messages.append((cycle, node, message))
            if not self.bench.reset_n[node]:
                self.bench.fail(f"node {node}: ring output carries {describe_message(message)} "
                                f"while the instance is in reset (cycle {cycle})")
            elif self.bench.quiesce[node]:
                self.bench.fail(f"node {node}: ring output carries {describe_message(message)} "
                                f"while ring_quiesce_i is high (cycle {cycle})")

    def seen(self, node, kind, initiator=None, enclave=None, since=0, until=None):
        """Cycles in which node's ring output carried a message of that kind."""
        return [cycle for cycle, where, message in self.messages
                if where == node and message["kind"] == kind and cycle >= since
                and (until is None or cycle <= until)
                and (initiator is None or message["initiator"] == initiator)
                and (enclave is None or message["enclave"] == enclave)]

    def returned(self, node, kind, since=0, enclave=None):
        """Cycles in which a message that node started reached node's own input."""
        return self.seen(upstream(node), kind, initiator=node, enclave=enclave, since=since)


class SystemEnv(Env):
    """The top-level environment with a cycle-exact monitor port, a ring watcher and token injection."""

    def __init__(self, dut, seed=1, name="system"):
        super().__init__(dut, seed=seed, name=name)
        bench = self.bench
        # The environment's own requesters stay idle, so their drivers are stopped
        for monitor in bench.monitors:
            driver = getattr(getattr(monitor, "host", None), "_run_coroutine_obj", None)
            if driver is not None:
                driver.cancel()
        bench.monitors = [ApbPort(bench, node) for node in range(NODES)]
        self.ports = bench.monitors
        self.ring = RingWatch(bench)
        self.injected = deque()
        self.deposits = []
        self.resets = [0] * NODES
        self.release_cycles = [None] * NODES
        self.irq_lag = [None] * NODES
        self.fence_done_cycles = [[] for _ in range(NODES)]
        bench.cycle_hooks.append(self._drive_ports)
        bench.sample_hooks.append(self._sample_ports)
        bench.reset_hooks.append(self._reset_port)
        bench.fence_hooks.append(self._fence_seen)

    # Cycle hooks
    def _drive_ports(self, cycle):
        bench = self.bench
        for node in range(NODES):
            if bench.reset_n[node] and self.release_cycles[node] is None:
                self.release_cycles[node] = cycle
        for port in self.ports:
            port.drive(cycle)
        for handle, value in self.deposits:
            handle.value = value
        self.deposits.clear()
        waiting = deque()
        while self.injected:
            token = self.injected.popleft()
            node, channel = token["node"], token["channel"]
            bit = 1 << (node * CONTROL_WIDTH + CONTROL_RETIRE + channel)
            if token["cycle"] > cycle or not bench.reset_n[node] or bench.control & bit:
                waiting.append(token)
                continue
            bench.control |= bit
            bench._set_retire(node, channel, EPOCH_TAG.pack(enclave=token["enclave"],
                                                            epoch=token["epoch"]))
            token["retire_cycle"] = cycle
            token["event"].set()
        self.injected = waiting

    def _sample_ports(self, cycle):
        self.ring.sample(cycle)
        for node, port in enumerate(self.ports):
            if self.bench.reset_n[node]:
                continue
            ready = as_int(port.pready.value)
            if ready != 0 and cycle > 2:
                self.bench.fail(f"node {node}: PREADY is {port.pready.value} while the instance "
                                f"is in reset (cycle {cycle})")

    def _reset_port(self, node):
        self.ports[node].abort()
        self.resets[node] += 1
        self.release_cycles[node] = None

    def _fence_seen(self, node, fence, phase):
        if phase == "done":
            self.fence_done_cycles[node].append(fence["done_cycle"])

    # Start
    async def start(self, watchdog=20000, own=None):
        await self.bench.start(watchdog)
        await self.bench.reset_all()
        await self.wait_announced(range(NODES))
        if own if own is not None else self.own_enable:
            await self.enable_ownership()

    async def wait_announced(self, nodes, limit=400):
        """Wait until the reset announcement of every listed node has come home."""
        for node in nodes:
            since = self.release_cycles[node] or 0
            await self.bench.wait_for(lambda node=node, since=since: self.ring.returned(
                node, RING_ANNOUNCE, since=since), limit, f"node {node} announcement back home")

    # Registers
    async def epoch_value(self, node, enclave):
        port = self.ports[node]
        await port.write(regs.EPOCH_SELECT, enclave)
        value = await port.read(regs.EPOCH_VALUE)
        return value & 0xFF, value >> 8 & 0xFF, value >> 16 & 0xFF

    async def check_epoch(self, node, enclave, what=""):
        """EPOCH_VALUE of an enclave against the model's epochs and counters; returns the fields."""
        await self.settle_epochs([node])
        seen = await self.epoch_value(node, enclave)
        counters = self.model.instances[node].counters
        wanted = (counters.epoch[enclave], counters.current[enclave], counters.previous[enclave])
        if seen != wanted:
            self.bench.fail(f"node {node} enclave {enclave} {what}: EPOCH_VALUE reads epoch "
                            f"{seen[0]} current {seen[1]} previous {seen[2]}, the model has epoch "
                            f"{wanted[0]} current {wanted[1]} previous {wanted[2]}")
        return seen

    async def check_no_errors(self, nodes=range(NODES), what=""):
        for node in nodes:
            if not self.bench.reset_n[node]:
                continue
            error = await self.ports[node].read(regs.ERROR)
            status = await self.ports[node].read(regs.IRQ_STATUS)
            if error or status & regs.IRQ_UNDERFLOW:
                self.bench.fail(f"node {node} {what}: ERROR reads {error:#x} and IRQ_STATUS "
                                f"{status:#x}, expected no counter underflow")

    async def sd_status(self, node):
        return await self.ports[node].read(regs.SD_STATUS)

    async def arm_irq(self, node, mask=regs.IRQ_SHOOTDOWN_DONE | regs.IRQ_SHOOTDOWN_TIMEOUT):
        """Enable and clear shootdown interrupts, so that irq_o marks the cycle DONE appears."""
        await self.ports[node].write(regs.IRQ_ENABLE, mask)
        await self.ports[node].write(regs.IRQ_STATUS, mask)

    def irq_after(self, node, cycle):
        rises = [rise for rise in self.bench.irq_rise[node] if rise > cycle]
        return rises[0] if rises else None

    # Shootdowns
    def _on_apb(self, node, operation):
        """SHOOTDOWN writes are booked here; every other write goes to the environment."""
        if not (operation["write"] and operation["addr"] == regs.SHOOTDOWN):
            super()._on_apb(node, operation)
            return
        if operation["error"]:
            return
        enclave = operation["wdata"] & 0x3F
        touched = getattr(self, "touched", None)
        if touched is not None:
            touched.add(enclave)
        scope_all = bool(operation["wdata"] & regs.SHOOTDOWN_SCOPE_ALL)
        nodes = [index for index in range(NODES) if self.bench.reset_n[index]] \
            if scope_all else [node]
        handles = [(index, self.model.bump_begin(index, enclave, time=operation["issue_cycle"],
                                                 shared=True))
                   for index in nodes]
        self.shootdowns[node] = {"enclave": enclave, "nodes": nodes, "handles": handles,
                                 "write_cycle": operation["cycle"], "done_cycle": None,
                                 "initiator": node}

    def _live_handles(self, record):
        """Bumps of a shootdown at instances that have not been reset since it was written."""
        return [(index, handle) for index, handle in record["handles"]
                if handle in self.model.instances[index].bumps]

    async def shootdown(self, node, enclave, scope_all=True, wait=True, limit=4000,
                        expect_error=False):
        data = enclave | (regs.SHOOTDOWN_SCOPE_ALL if scope_all else 0)
        write = await self.ports[node].write(regs.SHOOTDOWN, data, expect_error=expect_error)
        if not wait or write["error"]:
            return write
        return await self.wait_done(node, limit)

    async def wait_done(self, node, limit=4000):
        """Poll SD_STATUS back to back until DONE; a timeout fails the test."""
        record = self.shootdowns[node]
        record["busy_read"] = record["write_cycle"]
        start = self.bench.cycle
        while True:
            transfer = await self.ports[node].read_transfer(regs.SD_STATUS)
            status = transfer["data"]
            if not status & (regs.SD_DONE | regs.SD_TIMEOUT_BIT):
                record["busy_read"] = transfer["cycle"]
            if status & regs.SD_TIMEOUT_BIT:
                self.bench.fail(f"node {node}: shootdown of enclave {record['enclave']} timed out "
                                f"(SD_STATUS {status:#x}, cycle {transfer['cycle']})")
            if status & regs.SD_DONE:
                self.done_seen(node, transfer["cycle"])
                await self.settle_epochs()
                return record
            if self.bench.cycle - start > limit:
                self.bench.fail(f"node {node}: shootdown of enclave {record['enclave']} not DONE "
                                f"within {limit} cycles (SD_STATUS {status:#x})")

    def done_seen(self, node, cycle):
        """SD_STATUS read DONE: close the bumps and check that nothing of an old epoch is left."""
        record = self.shootdowns[node]
        if record is None or record["done_cycle"] is not None:
            return
        record["done_cycle"] = cycle
        live = self._live_handles(record)
        for index, handle in live:
            if handle.end is None:
                self.model.bump_end(index, handle, time=cycle)
        self.done_snapshot(record, sorted({index for index, _ in live}))

    async def calibrate_irq(self, node, enclave=63):
        """Cycles from SD_STATUS.done to the interrupt, from two local shootdowns.

        The two are polled at opposite cycle parities, so one of them reads SD_STATUS in the
        first cycle DONE shows, and the larger gap between that read and the interrupt is the lag.
        """
        lags = []
        for delay in (0, 1):
            await self.arm_irq(node)
            write = await self.shootdown(node, enclave, scope_all=False, wait=False)
            if delay:
                await self.bench.cycles(delay)
            record = await self.wait_done(node)
            await self.bench.cycles(4)
            rise = self.irq_after(node, write["cycle"])
            if rise is not None:
                lags.append(rise - record["done_cycle"])
        self.irq_lag[node] = max([0] + lags)
        self.bench.log.info("node %d: interrupt trails SD_STATUS.done by %d cycles", node,
                            self.irq_lag[node])

    async def done_cycle(self, node, record):
        """First cycle in which SD_STATUS shows DONE, from the polls and the interrupt."""
        await self.bench.cycles(4)
        upper = record["done_cycle"]
        rise = self.irq_after(node, record["write_cycle"])
        if rise is not None:
            upper = min(upper, rise - (self.irq_lag[node] or 0))
        if upper <= record["busy_read"]:
            upper = record["done_cycle"] if rise is None else min(rise, record["done_cycle"])
        return upper

    async def timed_shootdown(self, node, enclave, limit=4000):
        """SHOOTDOWN with scope all, polled to DONE; returns the write, the record and the DONE cycle."""
        if self.irq_lag[node] is None:
            await self.calibrate_irq(node)
        await self.arm_irq(node)
        write = await self.shootdown(node, enclave, wait=False)
        record = await self.wait_done(node, limit)
        return write, record, await self.done_cycle(node, record)

    async def shootdown_when_accepted(self, node, enclave, scope_all=True, limit=600):
        """Write SHOOTDOWN back to back until it is taken; returns every attempt."""
        data = enclave | (regs.SHOOTDOWN_SCOPE_ALL if scope_all else 0)
        attempts = []
        start = self.bench.cycle
        while True:
            operation = await self.ports[node].write(regs.SHOOTDOWN, data, expect_error=None)
            attempts.append(operation)
            if not operation["error"]:
                return attempts
            if self.bench.cycle - start > limit:
                self.bench.fail(f"node {node}: SHOOTDOWN still refused {limit} cycles after the "
                                f"first attempt at cycle {attempts[0]['cycle']}")

    async def poll_finished(self, node, limit):
        """Poll SD_STATUS until busy clears; returns (status, cycle)."""
        start = self.bench.cycle
        while True:
            transfer = await self.ports[node].read_transfer(regs.SD_STATUS)
            status = transfer["data"]
            if not status & regs.SD_BUSY:
                return status, transfer["cycle"]
            if self.bench.cycle - start > limit:
                self.bench.fail(f"node {node}: SD_STATUS still busy ({status:#x}) after {limit} "
                                f"cycles")

    def settle_shootdown(self, node):
        """Close the model's bumps of a shootdown that ended without DONE.

        An instance bumped if the command reached its ring input while it was out of reset,
        and the initiator bumped when it took the write.
        """
        record = self.shootdowns[node]
        if record is None or record["done_cycle"] is not None:
            return
        record["done_cycle"] = "settled"
        since = record["write_cycle"]
        for index, handle in self._live_handles(record):
            if handle.end is not None:
                continue
            if index == node:
                self.model.bump_end(index, handle, time=since + 1)
                continue
            arrivals = self.ring.seen(upstream(index), RING_COMMAND, initiator=node,
                                      enclave=record["enclave"], since=since)
            if arrivals:
                self.model.bump_end(index, handle, time=arrivals[0] + 1)
            else:
                self.model.instances[index].bumps.remove(handle)

    # Retire tokens
    def hold(self, nodes):
        for node in nodes:
            self.bench.cores[node].hold_tokens()

    def release(self, node, predicate=None, delay=0):
        """Return held tokens that match, one a cycle per channel; keep holding the others."""
        released = []
        for port in self.bench.cores[node].ports:
            keep = []
            for request in port.held:
                if predicate is None or predicate(request):
                    port.schedule_token(request, self.bench.cycle + 1 + delay)
                    released.append(request)
                else:
                    keep.append(request)
            port.held = keep
            if predicate is None:
                port.hold_tokens = False
        return released

    def inject_token(self, node, channel, enclave, epoch, at_cycle=None):
        """Drive a retire token that no response asked for, outside the model's bookkeeping."""
        token = {"node": node, "channel": channel, "enclave": enclave, "epoch": epoch,
                 "cycle": self.bench.cycle + 1 if at_cycle is None else at_cycle,
                 "retire_cycle": None, "event": Event()}
        self.injected.append(token)
        return token

    def deposit(self, handle, value):
        """Write a testbench signal in the next drive phase."""
        self.deposits.append((handle, value))

    # Pages and traffic
    def enclave_pages(self, space, owner, count, va_base, key=None, perms="rwx"):
        """count 4 KiB pages of one 2 MiB block owned uniformly by owner, mapped from va_base."""
        block = self.data(PageSize.SIZE_2M)
        self.own_page(block, MB2, owner, key=owner if key is None else key)
        pages = []
        for index in range(count):
            va = va_base + index * KB4
            pa = block + index * KB4
            space.map(va, pa, PageSize.SIZE_4K, perms)
            pages.append((va, pa))
        return pages, block

    def expected(self, node, va, access=Access.LOAD, virt=False, priv=Priv.S, hlvx=False):
        """Outcome that the model gives now for a request at an instance."""
        ctx = self.model.context(node, virt, priv)
        return translate(self.memory, ctx, ModelRequest(va, Access(access), hlvx),
                         self.model.own_config(node))

    async def traffic(self, node, vas, count, virt=False, ports=(FETCH, LOAD, STORE), limit=4000):
        """count requests spread over ports and pages; returns them once all are answered."""
        if self.own_dirty:
            await self.flush_ownership()
        core = self.bench.cores[node]
        requests = []
        for index in range(count):
            port = ports[index % len(ports)]
            va = vas[index % len(vas)] + 8 * self.random.randrange(512)
            requests.append(core.request(port, va, priv=1, virt=int(virt)))
        for request in requests:
            await self.bench.wait_request(request, limit)
        return requests

    async def warm(self, node, vas, virt=False, ports=(FETCH, LOAD, STORE)):
        for va in vas:
            for port in ports:
                await self.access(node, port, va, priv=1, virt=int(virt))

    def require(self, condition, message):
        if not condition:
            self.bench.fail(message)

