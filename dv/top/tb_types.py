"""Packed types of the shared package, as the testbench sees them on the flat ports."""

from dataclasses import dataclass, fields


class Packed:
    """A packed struct: fields listed from the most significant down."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = []
        offset = sum(width for _, width in fields)
        self.width = offset
        for field, width in fields:
            offset -= width
            self.fields.append((field, offset, width))

    def unpack(self, value):
        return {field: (value >> offset) & ((1 << width) - 1) for field, offset, width in self.fields}

    def pack(self, **values):
        word = 0
        for field, offset, width in self.fields:
            value = values.pop(field, 0)
            if value < 0 or value >> width:
                raise ValueError(f"{self.name}.{field}={value:#x} does not fit {width} bits")
            word |= value << offset
        if values:
            raise KeyError(f"{self.name} has no field {', '.join(values)}")
        return word


XLATE_REQ = Packed("xlate_req_t", [
    ("tag", 6), ("vaddr", 64), ("priv", 1), ("virt", 1), ("access", 2), ("hlvx", 1)])

EPOCH_TAG = Packed("epoch_tag_t", [("enclave", 6), ("epoch", 8)])

XLATE_RESP = Packed("xlate_resp_t", [
    ("tag", 6), ("fault", 1), ("paddr", 40), ("key", 6), ("pbmt", 2), ("tag_enclave", 6),
    ("tag_epoch", 8), ("cause", 5), ("tval", 64), ("gpa_valid", 1), ("gpa", 50), ("implicit", 1)])

FENCE_REQ = Packed("fence_req_t", [
    ("kind", 3), ("virt", 1), ("addr_valid", 1), ("addr", 64), ("id_valid", 1), ("id", 16),
    ("vmid", 14)])

CSR_WRITE = Packed("csr_write_t", [("data", 64), ("select", 3)])

RING_MSG = Packed("ring_msg_t", [
    ("kind", 2), ("initiator", 2), ("responder", 2), ("seq", 4), ("enclave", 6)])

RING_EMPTY, RING_COMMAND, RING_ACK, RING_ANNOUNCE = range(4)

# Bits of one instance in tb_control_i and tb_status_o of the ring wrapper
CONTROL_WIDTH = 10
CONTROL_RESET_N = 0
CONTROL_QUIESCE = 1
CONTROL_VALID = (2, 3, 4)
CONTROL_RETIRE = 5
CONTROL_FENCE = 8
CONTROL_CSR = 9

STATUS_WIDTH = 11
STATUS_READY = (0, 1, 2)
STATUS_RESP_VALID = (3, 4, 5)
STATUS_FENCE_READY = 6
STATUS_FENCE_DONE = 7
STATUS_IRQ = 8
STATUS_ARVALID = 9
STATUS_RREADY = 10

# Order of tb_widths_o, most significant first
WIDTH_FIELD = 16
WIDTH_CHECKS = [
    ("xlate_req_t", XLATE_REQ.width), ("xlate_resp_t", XLATE_RESP.width),
    ("epoch_tag_t", EPOCH_TAG.width), ("fence_req_t", FENCE_REQ.width),
    ("csr_write_t", CSR_WRITE.width), ("ring_msg_t", RING_MSG.width),
    ("control", CONTROL_WIDTH), ("status", STATUS_WIDTH)]

PORTS = ("fetch", "load", "store")
NODES = 4


def check_widths(value):
    """Compare the table widths above with the ones the compiled wrapper reports."""
    problems = []
    for index, (name, width) in enumerate(reversed(WIDTH_CHECKS)):
        seen = (value >> (index * WIDTH_FIELD)) & ((1 << WIDTH_FIELD) - 1)
        if seen != width:
            problems.append(f"{name}: testbench {width} bits, design {seen} bits")
    return problems


@dataclass(frozen=True)
class UnitSizes:
    """Unit sizes of the compiled design, in the order of tb_sizes_o, most significant first.

    The last two are the widths of l2_slot_t and l2_slots_t, which name the L1 slots on the
    ports between the L1s and the L2.
    """
    itlb_entries: int
    dtlb_entries: int
    itlb_slots: int
    dtlb_slots: int
    miss_queue_depth: int
    walkers: int
    pwc_s1_entries: int
    pwc_g_entries: int
    own_cache_entries: int
    l2_slot_width: int
    l2_slots_width: int

    @property
    def port_dtlb_slots(self):
        """Data-TLB slots that the masks of the L1-L2 ports can name."""
        return self.l2_slots_width - self.itlb_slots

    @property
    def l1_slots(self):
        return self.itlb_slots + self.dtlb_slots


# The full sizes that the architecture gives, and the package's layout sizes. A build of
# any other sizes fails the bench, so that a shrunk unit cannot quietly shorten a test.
FULL_SIZES = UnitSizes(itlb_entries=32, dtlb_entries=48, itlb_slots=4, dtlb_slots=8,
                       miss_queue_depth=8, walkers=4, pwc_s1_entries=32, pwc_g_entries=64,
                       own_cache_entries=64, l2_slot_width=5, l2_slots_width=12)
LAYOUT_SIZES = UnitSizes(itlb_entries=16, dtlb_entries=8, itlb_slots=4, dtlb_slots=4,
                         miss_queue_depth=8, walkers=2, pwc_s1_entries=8, pwc_g_entries=16,
                         own_cache_entries=32, l2_slot_width=5, l2_slots_width=12)


def read_sizes(value):
    """Unit sizes from the value of tb_sizes_o, or None where a field reads zero."""
    names = [field.name for field in fields(UnitSizes)]
    values = {}
    for index, name in enumerate(reversed(names)):
        values[name] = (value >> (index * WIDTH_FIELD)) & ((1 << WIDTH_FIELD) - 1)
    if not all(values.values()):
        return None
    return UnitSizes(**values)
