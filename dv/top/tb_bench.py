"""Ring testbench: one cycle loop that drives and samples every instance's ports."""

import heapq
import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly
from cocotbext.apb import ApbBus, ApbHost
from cocotbext.axi import AxiWriteBus
from cocotbext.axi.axi_ram import AxiRamWrite
from cocotbext.axi.sparse_memory import SparseMemory

from tb_types import (CONTROL_CSR, CONTROL_FENCE, CONTROL_QUIESCE, CONTROL_RESET_N,
                      CONTROL_RETIRE, CONTROL_VALID, CONTROL_WIDTH, CSR_WRITE, EPOCH_TAG,
                      FENCE_REQ, NODES, PORTS, STATUS_ARVALID, STATUS_FENCE_DONE,
                      STATUS_FENCE_READY, STATUS_IRQ, STATUS_READY, STATUS_RESP_VALID,
                      STATUS_RREADY, STATUS_WIDTH, XLATE_REQ, XLATE_RESP, check_widths,
                      read_sizes, FULL_SIZES, LAYOUT_SIZES)

CLOCK_PS = 12500
ACCESS_LOAD, ACCESS_STORE, ACCESS_AMO, ACCESS_EXEC = range(4)
PORT_ACCESS = {0: (ACCESS_EXEC,), 1: (ACCESS_LOAD,), 2: (ACCESS_STORE, ACCESS_AMO)}
AXI_OKAY, AXI_SLVERR, AXI_DECERR = 0, 2, 3
AXI_READS = 8
# Address-channel attributes of both directions, by the interface specification's
# Memory interface (None: checked elsewhere)
LOG_WRITE_ATTRIBUTES = {"awaddr": None, "awlen": 3, "awsize": 3, "awburst": 1, "awlock": 0,
                        "awcache": 0b0010, "awprot": 0b001, "awqos": 0, "awuser": 0}
READ_ATTRIBUTES = {"arlock": 0, "arcache": 0b0010, "arprot": 0b001, "arqos": 0}


class BenchError(AssertionError):
    pass


def as_int(value):
    """Integer of a sampled vector, or None when it holds X or Z."""
    try:
        return int(value)
    except ValueError:
        return None


class Request:
    """One translation request and, once answered, its response."""

    def __init__(self, port, vaddr, priv=1, virt=0, access=None, hlvx=0, note=""):
        self.port = port
        self.vaddr = vaddr
        self.priv = priv
        self.virt = virt
        self.access = PORT_ACCESS[port][0] if access is None else access
        self.hlvx = hlvx
        self.note = note
        self.node = None
        self.tag = None
        self.queued_cycle = None
        self.present_cycle = None
        self.accept_cycle = None
        self.resp_cycle = None
        self.resp = None
        self.retire_cycle = None
        self.done = Event()

    @property
    def latency(self):
        return self.resp_cycle - self.accept_cycle

    @property
    def fault(self):
        return bool(self.resp["fault"])

    @property
    def epoch_tag(self):
        return (self.resp["tag_enclave"], self.resp["tag_epoch"])

    def describe(self):
        text = (f"node {self.node} {PORTS[self.port]} tag {self.tag} va {self.vaddr:#x} "
                f"access {self.access} priv {self.priv} virt {self.virt} hlvx {self.hlvx}")
        if self.accept_cycle is not None:
            text += f" accepted {self.accept_cycle}"
        if self.resp is not None:
            resp = self.resp
            if resp["fault"]:
                text += (f" -> fault cause {resp['cause']} tval {resp['tval']:#x} "
                         f"gpa {resp['gpa']:#x}/{resp['gpa_valid']} implicit {resp['implicit']}")
            else:
                text += (f" -> pa {resp['paddr']:#x} key {resp['key']} pbmt {resp['pbmt']}")
            text += f" tag ({resp['tag_enclave']},{resp['tag_epoch']}) at {self.resp_cycle}"
        if self.note:
            text += f" [{self.note}]"
        return text


class CorePort:
    """One translation port: request driver, response checker and retire channel."""

    def __init__(self, core, index):
        self.core = core
        self.bench = core.bench
        self.index = index
        self.queue = deque()
        self.presenting = None
        self.outstanding = {}
        self.tokens = []
        self.token_seq = 0
        self.retire_delay = (1, 12)
        self.hold_tokens = False
        self.held = []
        self.accepted = 0
        self.answered = 0
        self.on_response = []

    def reset(self):
        self.queue.clear()
        self.presenting = None
        self.outstanding.clear()
        self.tokens.clear()
        self.held.clear()

    def submit(self, request, at_cycle=None):
        request.node = self.core.node
        request.queued_cycle = self.bench.cycle if at_cycle is None else at_cycle
        self.queue.append(request)
        return request

    def free_tag(self):
        used = set(self.outstanding)
        free = [tag for tag in range(64) if tag not in used]
        return self.bench.random.choice(free) if free else None

    def drive(self, cycle):
        if self.presenting is None and self.queue and self.queue[0].queued_cycle <= cycle:
            tag = self.free_tag()
            if tag is not None:
                request = self.queue.popleft()
                request.tag = tag
                request.present_cycle = cycle
                self.presenting = request
                return XLATE_REQ.pack(tag=tag, vaddr=request.vaddr, priv=request.priv,
                                      virt=request.virt, access=request.access,
                                      hlvx=request.hlvx)
        return None

    def accept(self, cycle):
        request = self.presenting
        self.presenting = None
        request.accept_cycle = cycle
        self.outstanding[request.tag] = request
        self.accepted += 1
        for hook in self.bench.accept_hooks:
            hook(request)

    def respond(self, cycle, resp):
        request = self.outstanding.pop(resp["tag"], None)
        if request is None:
            self.bench.fail(f"node {self.core.node} {PORTS[self.index]}: response with tag "
                            f"{resp['tag']} that no outstanding request carries (cycle {cycle})")
            return
        request.resp = resp
        request.resp_cycle = cycle
        self.answered += 1
        self.bench.responses.append(request)
        if self.hold_tokens:
            self.held.append(request)
        else:
            self.schedule_token(request, cycle + self.bench.random.randint(*self.retire_delay))
        for hook in self.bench.response_hooks + self.on_response:
            hook(request)
        request.done.set()

    def schedule_token(self, request, cycle):
        self.token_seq += 1
        heapq.heappush(self.tokens, (cycle, self.token_seq, request))

    def release_tokens(self, delay=0):
        """Return every held token, one a cycle from delay cycles on."""
        self.hold_tokens = False
        for request in self.held:
            self.schedule_token(request, self.bench.cycle + 1 + delay)
        self.held.clear()

    def token(self, cycle):
        if self.tokens and self.tokens[0][0] <= cycle:
            request = heapq.heappop(self.tokens)[2]
            request.retire_cycle = cycle
            self.bench.retired.append(request)
            for hook in self.bench.retire_hooks:
                hook(request)
            return EPOCH_TAG.pack(enclave=request.resp["tag_enclave"],
                                  epoch=request.resp["tag_epoch"])
        return None

    @property
    def unretired(self):
        return [item[2] for item in self.tokens] + list(self.held)


class Core:
    """Core model beside one instance: three translation ports, fences and context CSRs."""

    def __init__(self, bench, node):
        self.bench = bench
        self.node = node
        self.ports = [CorePort(self, index) for index in range(3)]
        self.csr_queue = deque()
        self.fence_queue = deque()
        self.fence_presenting = None
        self.fences_pending = deque()
        self.fences_done = []

    def reset(self, cycle):
        for port in self.ports:
            port.reset()
        self.csr_queue.clear()
        self.fence_queue.clear()
        self.fence_presenting = None
        self.fences_pending.clear()

    # Requests
    def request(self, port, vaddr, **kwargs):
        at_cycle = kwargs.pop("at_cycle", None)
        return self.ports[port].submit(Request(port, vaddr, **kwargs), at_cycle)

    def fetch(self, vaddr, **kwargs):
        return self.request(0, vaddr, **kwargs)

    def load(self, vaddr, **kwargs):
        return self.request(1, vaddr, **kwargs)

    def store(self, vaddr, **kwargs):
        kwargs.setdefault("access", ACCESS_STORE)
        return self.request(2, vaddr, **kwargs)

    @property
    def outstanding(self):
        return sum(len(port.outstanding) + (port.presenting is not None) + len(port.queue)
                   for port in self.ports)

    @property
    def unretired(self):
        return [request for port in self.ports for request in port.unretired]

    def hold_tokens(self, hold=True):
        for port in self.ports:
            port.hold_tokens = hold

    def release_tokens(self, delay=0):
        for port in self.ports:
            port.release_tokens(delay)

    # Context CSRs
    def write_csr(self, select, data):
        event = Event()
        self.csr_queue.append((select, data, event))
        return event

    # Fences
    def fence_model(self, fence, word):
        """Queue a fence of the reference model's kind, packed as the port carries it."""
        record = {"fence": fence, "word": word, "done": Event(), "accept_cycle": None,
                  "done_cycle": None}
        self.fence_queue.append(record)
        return record


class Monitor:
    """APB master of one instance, with an observer of every completed transfer."""

    def __init__(self, bench, node):
        self.bench = bench
        self.node = node
        dut = bench.dut
        bus = ApbBus.from_prefix(dut, f"apb{node}", optional_signals=["penable", "pstrb", "pprot"])
        self.host = ApbHost(bus, dut.clk_i)
        self.host.log.setLevel(logging.WARNING)
        self.psel = getattr(dut, f"apb{node}_psel")
        self.penable = getattr(dut, f"apb{node}_penable")
        self.pready = getattr(dut, f"apb{node}_pready")
        self.pslverr = getattr(dut, f"apb{node}_pslverr")
        self.prdata = getattr(dut, f"apb{node}_prdata")
        self.pending = deque()
        self.transfers = []

    @property
    def busy(self):
        return bool(self.pending)

    def sample(self, cycle):
        if not self.pending:
            return
        if not (as_int(self.psel.value) and as_int(self.penable.value)):
            return
        ready = as_int(self.pready.value)
        if ready is None:
            self.bench.fail(f"node {self.node}: PREADY is unknown in an access phase")
        if not ready:
            return
        operation = self.pending.popleft()
        operation["cycle"] = cycle
        operation["error"] = as_int(self.pslverr.value)
        operation["data"] = None if operation["write"] else as_int(self.prdata.value)
        self.transfers.append(operation)
        self.host.queue_rx.clear()
        for hook in self.bench.apb_hooks:
            hook(self.node, operation)
        expect = operation["expect_error"]
        if expect is not None and operation["error"] != int(expect):
            self.bench.fail(
                f"node {self.node}: APB {'write' if operation['write'] else 'read'} of "
                f"{operation['addr']:#05x} answered PSLVERR={operation['error']}, "
                f"expected {int(expect)} (cycle {cycle})")
        operation["event"].set()

    def _issue(self, write, addr, data, expect_error, strb, prot):
        operation = {"write": write, "addr": addr, "wdata": data, "expect_error": expect_error,
                     "event": Event(), "issue_cycle": self.bench.cycle}
        self.pending.append(operation)
        if write:
            self.host.write_nowait(addr, data, strb=strb, prot=prot)
        else:
            self.host.read_nowait(addr, prot=prot)
        return operation

    async def write(self, addr, data, expect_error=False, strb=-1, prot=0):
        operation = self._issue(True, addr, data, expect_error, strb, prot)
        await self.bench.wait_event(operation["event"], 2000,
                                    f"node {self.node} APB write of {addr:#x}")
        return operation

    async def read(self, addr, expect_error=False, prot=0):
        operation = self._issue(False, addr, 0, expect_error, -1, prot)
        await self.bench.wait_event(operation["event"], 2000,
                                    f"node {self.node} APB read of {addr:#x}")
        return operation["data"]

    async def write_many(self, addr, data, count):
        """Queue count writes back to back and wait for the last."""
        operations = [self._issue(True, addr, data, False, -1, 0) for _ in range(count)]
        await self.bench.wait_event(operations[-1]["event"], 8 * count + 2000,
                                    f"node {self.node} {count} APB writes of {addr:#x}")
        return operations

    async def read_transfer(self, addr, expect_error=False):
        operation = self._issue(False, addr, 0, expect_error, -1, 0)
        await self.bench.wait_event(operation["event"], 2000,
                                    f"node {self.node} APB read of {addr:#x}")
        return operation


class RecordingRamWrite(AxiRamWrite):
    """Write side of the shared memory that keeps every write and can answer with errors."""

    def __init__(self, *args, bench=None, node=0, **kwargs):
        super().__init__(*args, **kwargs)
        self.bench = bench
        self.node = node
        self.bursts = 0
        self.log.setLevel(logging.WARNING)
        address_recv = self.aw_channel.recv
        data_recv = self.w_channel.recv

        async def checked_address():
            beat = await address_recv()
            self._check_address(beat)
            return beat

        async def checked_data():
            beat = await data_recv()
            strobes = as_int(beat.wstrb)
            if strobes != 0xFF:
                self.bench.fail(f"node {self.node} log write beat with WSTRB {strobes}, "
                                f"expected every strobe set")
            return beat

        self.aw_channel.recv = checked_address
        self.w_channel.recv = checked_data

    def _check_address(self, beat):
        """A log record is one 32-byte INCR burst of four 64-bit beats with AWUSER 0."""
        fields = {name: as_int(getattr(beat, name)) for name in LOG_WRITE_ATTRIBUTES}
        where = f"node {self.node} log write burst at cycle {self.bench.cycle}"
        if None in fields.values():
            self.bench.fail(f"{where}: unknown bits on the AW channel {fields}")
            return
        wrong = {name: value for name, value in fields.items()
                 if LOG_WRITE_ATTRIBUTES[name] is not None and value != LOG_WRITE_ATTRIBUTES[name]}
        if wrong or fields["awaddr"] & 31:
            self.bench.fail(f"{where}: {wrong or ''} AWADDR {fields['awaddr']:#x}, expected "
                            f"{ {name: value for name, value in LOG_WRITE_ATTRIBUTES.items() if value is not None} } "
                            f"on a 32-byte aligned address")
        self.bursts += 1

    def assert_reset(self, val=None):
        super().assert_reset(val)
        if val is not None:
            for channel in (self.aw_channel, self.w_channel, self.b_channel):
                channel.assert_reset(val)

    async def _write(self, address, data):
        self.bench.memory.writes.append((self.node, self.bench.cycle, address, bytes(data)))
        if self.bench.memory.write_error(address):
            raise IOError("injected write error")
        await super()._write(address, data)


class ReadPort:
    """Read side of the shared memory for one instance's AXI manager port."""

    def __init__(self, bench, node):
        self.bench = bench
        self.memory = bench.memory
        self.node = node
        dut = bench.dut
        prefix = f"axi{node}_"
        self.arid = getattr(dut, prefix + "arid")
        self.araddr = getattr(dut, prefix + "araddr")
        self.arlen = getattr(dut, prefix + "arlen")
        self.arsize = getattr(dut, prefix + "arsize")
        self.arburst = getattr(dut, prefix + "arburst")
        self.aruser = getattr(dut, prefix + "aruser")
        self.attributes = {name: getattr(dut, prefix + name) for name in READ_ATTRIBUTES}
        self.arready = getattr(dut, prefix + "arready")
        self.rvalid = getattr(dut, prefix + "rvalid")
        self.rid = getattr(dut, prefix + "rid")
        self.rdata = getattr(dut, prefix + "rdata")
        self.rresp = getattr(dut, prefix + "rresp")
        self.rlast = getattr(dut, prefix + "rlast")
        self.latency = 40
        self.jitter = 0
        self.stall = 0.0
        self.arready_now = 0
        self.pending = []
        self.held = []
        self.hold = None
        self.beat = None
        self.seq = 0
        self.ids = {}
        self.requests = 0
        self.responses = 0
        self.dropped = 0
        self.log = []
        self.driven = {}
        self._set(self.arready, 0)
        self._set(self.rvalid, 0)
        self._set(self.rlast, 1)

    def _set(self, handle, value):
        if self.driven.get(handle._name) != value:
            handle.value = value
            self.driven[handle._name] = value

    def reset(self):
        self.dropped += len(self.pending) + len(self.held) + (self.beat is not None)
        self.pending.clear()
        self.held.clear()
        self.ids.clear()
        self.beat = None

    @property
    def outstanding(self):
        return len(self.ids)

    def release(self, predicate=None):
        """Let held reads go, answering each as if its address handshake were now."""
        keep = []
        for item in self.held:
            if predicate is None or predicate(item):
                item["due"] = self.bench.cycle + self.latency
                self.seq += 1
                heapq.heappush(self.pending, (item["due"], self.seq, item))
            else:
                keep.append(item)
        self.held = keep

    def drive(self, cycle, in_reset):
        if in_reset:
            self._set(self.arready, 0)
            self._set(self.rvalid, 0)
            return
        stall = self.stall and self.bench.random.random() < self.stall
        self.arready_now = 0 if stall else 1
        self._set(self.arready, self.arready_now)
        if self.beat is None and self.pending and self.pending[0][0] <= cycle:
            self.beat = heapq.heappop(self.pending)[2]
            self._set(self.rid, self.beat["id"])
            self._set(self.rdata, self.beat["data"])
            self._set(self.rresp, self.beat["resp"])
            self._set(self.rlast, 1)
        self._set(self.rvalid, int(self.beat is not None))

    def sample(self, cycle, arvalid, rready):
        if self.beat is not None and rready:
            item = self.beat
            self.beat = None
            self.responses += 1
            self.ids.pop(item["id"], None)
            item["resp_cycle"] = cycle
        if arvalid and self.arready_now:
            self.accept(cycle)

    def accept(self, cycle):
        arid = as_int(self.arid.value)
        addr = as_int(self.araddr.value)
        length = as_int(self.arlen.value)
        size = as_int(self.arsize.value)
        burst = as_int(self.arburst.value)
        user = as_int(self.aruser.value)
        where = f"node {self.node} AXI read at cycle {cycle}"
        if None in (arid, addr, length, size, burst, user):
            self.bench.fail(f"{where}: unknown bits on the AR channel")
            return
        if length != 0 or size != 3 or burst != 1 or addr & 7:
            self.bench.fail(f"{where}: ARLEN {length} ARSIZE {size} ARBURST {burst} "
                            f"ARADDR {addr:#x}, expected one aligned 64-bit INCR beat")
        attributes = {name: as_int(handle.value) for name, handle in self.attributes.items()}
        if attributes != READ_ATTRIBUTES:
            self.bench.fail(f"{where}: {attributes}, expected {READ_ATTRIBUTES}")
        if arid in self.ids:
            self.bench.fail(f"{where}: ID {arid} reused while its read is outstanding")
        if len(self.ids) >= AXI_READS:
            self.bench.fail(f"{where}: more than {AXI_READS} reads outstanding")
        self.requests += 1
        item = {"id": arid, "addr": addr, "key": user, "cycle": cycle, "node": self.node,
                "data": int.from_bytes(self.memory.read(addr & ~7, 8), "little"),
                "resp": self.memory.read_error(addr)}
        self.ids[arid] = item
        self.log.append(item)
        for hook in self.memory.read_hooks:
            hook(item)
        if self.hold is not None and self.hold(item):
            self.held.append(item)
            return
        item["due"] = cycle + self.latency + (self.bench.random.randint(0, self.jitter)
                                              if self.jitter else 0)
        self.seq += 1
        heapq.heappush(self.pending, (item["due"], self.seq, item))


class SharedMemory:
    """One memory behind the four AXI ports, mirrored from the reference model's memory."""

    def __init__(self):
        self.mem = SparseMemory(1 << 40)
        self.errors = {}
        self.write_errors = set()
        self.writes = []
        self.read_hooks = []
        self.model_memory = None

    def attach(self, model_memory):
        """Copy the model's memory and follow its later writes."""
        self.model_memory = model_memory
        for address, value in model_memory.words().items():
            self.mem.write(address, value.to_bytes(8, "little"))
        model_memory.listeners.append(self._mirror)

    def _mirror(self, address, data):
        self.mem.write(address, data)

    def read(self, address, length):
        return self.mem.read(address, length)

    def write64(self, address, value):
        self.mem.write(address & ~7, (value & ((1 << 64) - 1)).to_bytes(8, "little"))

    def read64(self, address):
        return int.from_bytes(self.mem.read(address & ~7, 8), "little")

    def set_error(self, address, resp=AXI_SLVERR):
        """Answer reads of the 4 KiB page holding address with SLVERR or DECERR."""
        self.model_memory.set_error(address)
        self.errors[address & ~0xFFF] = resp

    def clear_error(self, address):
        self.model_memory.set_error(address, False)
        self.errors.pop(address & ~0xFFF, None)

    def read_error(self, address):
        if self.model_memory is not None and self.model_memory.read_error(address):
            return self.errors.get(address & ~0xFFF, AXI_SLVERR)
        return AXI_OKAY

    def write_error(self, address):
        return (address & ~0x1F) in self.write_errors


class Bench:
    """Four instances, their core models, monitor ports and the shared memory."""

    def __init__(self, dut, seed=1, name="test"):
        self.dut = dut
        self.name = name
        self.random = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.sizes = None
        self.log = logging.getLogger("cocotb.bench")
        # The bus models announce themselves at INFO whatever level is set, so filter
        for node in range(NODES):
            for name in (f"cocotb.{dut._name}.axi{node}", f"cocotb.apb_host.apb{node}"):
                logger = logging.getLogger(name)
                logger.setLevel(logging.WARNING)
                if not logger.filters:
                    logger.addFilter(lambda record: record.levelno >= logging.WARNING)
        self.memory = SharedMemory()
        self.cores = [Core(self, node) for node in range(NODES)]
        self.monitors = [Monitor(self, node) for node in range(NODES)]
        self.reads = [ReadPort(self, node) for node in range(NODES)]
        self.writes = []
        for node in range(NODES):
            bus = AxiWriteBus.from_prefix(dut, f"axi{node}")
            # The write model follows the bench's own reset calls, because it would sample
            # the unknown outputs of an instance before its first clock edge.
            write = RecordingRamWrite(bus, dut.clk_i, None, mem=self.memory.mem, bench=self,
                                      node=node)
            write.assert_reset(True)
            self.writes.append(write)
        self.reset_n = [0] * NODES
        self.write_resets = {}
        self.quiesce = [0] * NODES
        self.responses = []
        self.retired = []
        self.response_hooks = []
        self.cycle_hooks = []
        self.irq = [0] * NODES
        self.irq_rise = [[] for _ in range(NODES)]
        self.waiters = []
        self.waiter_seq = 0
        self.deadline = None
        self.watchdog_limit = None
        self.status = 0
        self.driven = {}
        self.handles = {name: getattr(dut, name) for name in (
            "tb_control_i", "tb_fetch_req_i", "tb_load_req_i", "tb_store_req_i",
            "tb_retire_tag_i", "tb_fence_req_i", "tb_csr_write_i")}
        self.req_words = [[0] * NODES for _ in range(3)]
        self.fence_words = [0] * NODES
        self.csr_words = [0] * NODES
        self.retire_words = [0] * NODES
        self.resp_handles = [dut.tb_fetch_resp_o, dut.tb_load_resp_o, dut.tb_store_resp_o]
        self.accept_hooks = []
        self.retire_hooks = []
        self.csr_hooks = []
        self.fence_hooks = []
        self.apb_hooks = []
        self.sample_hooks = []
        self.reset_hooks = []
        self.csr_writes = []
        self.loop = None

    # Set-up
    async def start(self, watchdog=20000):
        problems = check_widths(as_int(self.dut.tb_widths_o.value) or 0)
        if problems:
            raise BenchError("packed layouts disagree with the design: " + "; ".join(problems))
        self.sizes = read_sizes(as_int(self.dut.tb_sizes_o.value) or 0)
        if self.sizes is None:
            raise BenchError(f"tb_sizes_o reads {self.dut.tb_sizes_o.value}, which gives no unit size")
        if self.sizes not in (FULL_SIZES, LAYOUT_SIZES):
            raise BenchError(f"unit sizes {self.sizes} are neither the full nor the layout sizes")
        self.log.info("unit sizes: %s", self.sizes)
        self.watchdog(watchdog)
        self._write_inputs(force=True)
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_PS, unit="ps").start())
        self.loop = cocotb.start_soon(self._run())
        await self.cycles(4)

    def watchdog(self, cycles):
        """Fail the test once it has run this many more cycles."""
        self.watchdog_limit = cycles
        self.deadline = self.cycle + cycles

    def fail(self, message):
        self.errors.append(message)
        self.log.error(message)
        raise BenchError(message)

    # Cycle loop
    # Inputs change at the falling edge and outputs are read once they have settled, so every
    # handshake is judged on the values that the next rising edge samples.
    async def _run(self):
        falling = FallingEdge(self.dut.clk_i)
        settled = ReadOnly()
        while True:
            await falling
            self.cycle += 1
            if self.deadline is not None and self.cycle > self.deadline:
                self.fail(f"watchdog: the test ran past {self.watchdog_limit} cycles "
                          f"(cycle {self.cycle}) without finishing")
            self._drive()
            await settled
            self._sample()

    def _drive(self):
        cycle = self.cycle
        # The write models drive their readies, so they change reset only in this phase
        for node, state in self.write_resets.items():
            self.writes[node].assert_reset(state)
        self.write_resets.clear()
        control = 0
        for node, core in enumerate(self.cores):
            bits = 0
            if self.reset_n[node]:
                bits |= 1 << CONTROL_RESET_N
            if self.quiesce[node]:
                bits |= 1 << CONTROL_QUIESCE
            in_reset = not self.reset_n[node]
            if not in_reset:
                for index, port in enumerate(core.ports):
                    word = port.drive(cycle)
                    if word is not None:
                        self.req_words[index][node] = word
                    if port.presenting is not None:
                        bits |= 1 << CONTROL_VALID[index]
                    token = port.token(cycle)
                    if token is not None:
                        bits |= 1 << (CONTROL_RETIRE + index)
                        self._set_retire(node, index, token)
                if core.fence_presenting is None and core.fence_queue:
                    fence = core.fence_queue.popleft()
                    core.fence_presenting = fence
                    self.fence_words[node] = fence["word"]
                if core.fence_presenting is not None:
                    bits |= 1 << CONTROL_FENCE
                if core.csr_queue:
                    select, data, event = core.csr_queue.popleft()
                    self.csr_words[node] = CSR_WRITE.pack(data=data, select=select)
                    self.csr_writes.append((node, select, data, event))
                    bits |= 1 << CONTROL_CSR
            self.reads[node].drive(cycle, in_reset)
            control |= bits << (node * CONTROL_WIDTH)
        self.control = control
        for hook in self.cycle_hooks:
            hook(cycle)
        self._write_inputs()

    def _set_retire(self, node, index, token):
        word = self.retire_words[node]
        shift = index * EPOCH_TAG.width
        word &= ~(((1 << EPOCH_TAG.width) - 1) << shift)
        self.retire_words[node] = word | (token << shift)

    def _write_inputs(self, force=False):
        values = {
            "tb_control_i": getattr(self, "control", 0),
            "tb_fetch_req_i": self._join(self.req_words[0], XLATE_REQ.width),
            "tb_load_req_i": self._join(self.req_words[1], XLATE_REQ.width),
            "tb_store_req_i": self._join(self.req_words[2], XLATE_REQ.width),
            "tb_retire_tag_i": self._join(self.retire_words, 3 * EPOCH_TAG.width),
            "tb_fence_req_i": self._join(self.fence_words, FENCE_REQ.width),
            "tb_csr_write_i": self._join(self.csr_words, CSR_WRITE.width),
        }
        for name, value in values.items():
            if force or self.driven.get(name) != value:
                self.handles[name].value = value
                self.driven[name] = value

    @staticmethod
    def _join(words, width):
        value = 0
        for node, word in enumerate(words):
            value |= word << (node * width)
        return value

    def _sample(self):
        cycle = self.cycle
        status = as_int(self.dut.tb_status_o.value)
        if status is None:
            status = self._resolve_status()
        self.status = status
        resp_vectors = [None, None, None]
        for node, core in enumerate(self.cores):
            bits = (status >> (node * STATUS_WIDTH)) & ((1 << STATUS_WIDTH) - 1)
            if not self.reset_n[node]:
                # Before the first clock edge in reset the flops still hold their start values
                if self.cycle > 2:
                    idle = self._idle_in_reset(node)
                    if bits & ~(1 << STATUS_IRQ) or not idle:
                        self.fail(f"node {node}: valid or ready asserted in reset "
                                  f"(status {bits:#05x}, write channels and PREADY "
                                  f"{'idle' if idle else 'active'}, cycle {cycle})")
                continue
            for index, port in enumerate(core.ports):
                if port.presenting is not None and bits >> STATUS_READY[index] & 1:
                    port.accept(cycle)
                if bits >> STATUS_RESP_VALID[index] & 1:
                    if resp_vectors[index] is None:
                        resp_vectors[index] = str(self.resp_handles[index].value)
                    port.respond(cycle, self._response(node, index, resp_vectors[index]))
            if core.fence_presenting is not None and bits >> STATUS_FENCE_READY & 1:
                fence = core.fence_presenting
                core.fence_presenting = None
                fence["accept_cycle"] = cycle
                core.fences_pending.append(fence)
                for hook in self.fence_hooks:
                    hook(node, fence, "accept")
            if bits >> STATUS_FENCE_DONE & 1:
                if not core.fences_pending:
                    self.fail(f"node {node}: fence done with no fence pending (cycle {cycle})")
                fence = core.fences_pending.popleft()
                fence["done_cycle"] = cycle
                core.fences_done.append(fence)
                for hook in self.fence_hooks:
                    hook(node, fence, "done")
                fence["done"].set()
            irq = bits >> STATUS_IRQ & 1
            if irq and not self.irq[node]:
                self.irq_rise[node].append(cycle)
            self.irq[node] = irq
            self.monitors[node].sample(cycle)
            self.reads[node].sample(cycle, bits >> STATUS_ARVALID & 1, bits >> STATUS_RREADY & 1)
        # CSR writes of this cycle reach requests accepted from the next cycle on
        for node, select, data, event in self.csr_writes:
            for hook in self.csr_hooks:
                hook(node, select, data)
            event.set()
        self.csr_writes.clear()
        for hook in self.sample_hooks:
            hook(cycle)
        self._wake(cycle)

    def _response(self, node, index, text):
        """Fields of one node's response; unknown bits only where the response leaves them unused."""
        width = XLATE_RESP.width
        piece = text[len(text) - (node + 1) * width:len(text) - node * width]
        if all(char in "01" for char in piece):
            return XLATE_RESP.unpack(int(piece, 2))
        fields = {}
        unknown = []
        for name, offset, bits in XLATE_RESP.fields:
            chunk = piece[width - offset - bits:width - offset]
            if all(char in "01" for char in chunk):
                fields[name] = int(chunk, 2)
            else:
                fields[name] = None
                unknown.append(name)
        fault = fields["fault"]
        unused = {"paddr", "key", "pbmt"} if fault else {"cause", "tval", "gpa_valid", "gpa",
                                                         "implicit"}
        if fault and not fields["gpa_valid"]:
            unused |= {"gpa", "implicit"}
        needed = [name for name in unknown if name not in unused]
        if fault is None or needed:
            self.fail(f"node {node} {PORTS[index]}: response with unknown bits in "
                      f"{', '.join(needed or ['fault'])} (cycle {self.cycle})")
        for name in unknown:
            fields[name] = 0
        return fields

    def _idle_in_reset(self, node):
        for name in (f"apb{node}_pready", f"axi{node}_awvalid", f"axi{node}_wvalid",
                     f"axi{node}_bready"):
            if as_int(getattr(self.dut, name).value) != 0:
                return False
        return True

    def _resolve_status(self):
        text = str(self.dut.tb_status_o.value)
        value = 0
        for node in range(NODES):
            lo = node * STATUS_WIDTH
            piece = text[len(text) - lo - STATUS_WIDTH:len(text) - lo]
            if any(char not in "01" for char in piece):
                if self.reset_n[node]:
                    self.fail(f"node {node}: unknown bits in the port handshakes ({piece}) "
                              f"out of reset (cycle {self.cycle})")
                continue
            value |= int(piece, 2) << lo
        return value

    # Waiting
    def _wake(self, cycle):
        while self.waiters and self.waiters[0][0] <= cycle:
            heapq.heappop(self.waiters)[2].set()

    async def cycles(self, count=1):
        """Return in the sample phase of the cycle count cycles ahead."""
        event = Event()
        self.waiter_seq += 1
        heapq.heappush(self.waiters, (self.cycle + count, self.waiter_seq, event))
        await event.wait()

    async def until(self, cycle):
        if cycle > self.cycle:
            await self.cycles(cycle - self.cycle)

    async def wait_for(self, predicate, limit, what):
        """Wait until predicate() holds, failing after limit cycles."""
        start = self.cycle
        while not predicate():
            if self.cycle - start >= limit:
                self.fail(f"timeout: {what} not seen within {limit} cycles "
                          f"(from cycle {start})")
            await self.cycles(1)
        return self.cycle

    async def wait_event(self, event, limit, what):
        return await self.wait_for(lambda: event.is_set(), limit, what)

    async def wait_request(self, request, limit=2000):
        await self.wait_for(lambda: request.resp is not None, limit,
                            f"response to {request.describe()}")
        return request

    async def drain(self, limit=4000, retire=True):
        """Wait until every request is answered and, optionally, every token returned."""
        def idle():
            for core in self.cores:
                if core.outstanding:
                    return False
                if retire and core.unretired:
                    return False
            return True

        for core in self.cores:
            if retire:
                core.release_tokens()
        await self.wait_for(idle, limit, "every request answered and retired")

    # Resets and quiesce
    async def reset_all(self, cycles=6):
        for node in range(NODES):
            self._enter_reset(node)
        await self.cycles(cycles)
        for node in range(NODES):
            self.release_reset(node)
        await self.cycles(2)

    def _enter_reset(self, node):
        self.reset_n[node] = 0
        self.quiesce[node] = 0
        self.cores[node].reset(self.cycle)
        self.reads[node].reset()
        self.write_resets[node] = True
        for hook in self.reset_hooks:
            hook(node)

    async def reset_node(self, node, cycles=4, quiesce=8):
        """Quiesce the ring node, reset its instance with its core, and release it."""
        if quiesce:
            self.quiesce[node] = 1
            await self.cycles(quiesce)
        self._enter_reset(node)
        await self.cycles(cycles)
        self.release_reset(node)

    def assert_reset(self, node):
        self._enter_reset(node)

    def release_reset(self, node):
        self.reset_n[node] = 1
        self.write_resets[node] = False

    # End of test
    def check_memory_ports(self):
        for read in self.reads:
            if read.responses + read.outstanding + read.dropped < read.requests:
                self.fail(f"node {read.node}: {read.requests} AXI reads accepted but only "
                          f"{read.responses} answered, {read.outstanding} outstanding, "
                          f"{read.dropped} dropped in reset")

    async def finish(self, drain=True, limit=4000):
        if drain:
            await self.drain(limit)
            await self.wait_for(lambda: all(read.outstanding == 0 for read in self.reads),
                                limit, "every AXI read answered")
        self.check_memory_ports()
        if self.errors:
            raise BenchError(self.errors[0])
