"""Small worlds for the model's unit tests."""

import pytest

from . import (Allocator, Context, GMode, GuestSpace, HostSpace, Memory, PageTable, Priv,
               S1Mode)

HOST_BASE = 0x8000_0000
GUEST_TABLE_BASE = 0x1_0000_0000


class World:
    def __init__(self, s1_mode=S1Mode.SV39, g_mode=GMode.BARE, memory=None):
        self.memory = memory or Memory()
        self.host = Allocator(HOST_BASE, 1 << 26)
        self.host_space = HostSpace(self.memory, self.host)
        self.gstage = None
        self.stage1 = None
        space = self.host_space
        if g_mode != GMode.BARE:
            self.gstage = PageTable(self.host_space, g_mode)
            space = GuestSpace(self.gstage, self.host, Allocator(GUEST_TABLE_BASE, 1 << 24))
        if s1_mode != S1Mode.BARE:
            self.stage1 = PageTable(space, s1_mode)
        self.s1_mode = s1_mode
        self.g_mode = g_mode

    def context(self, priv=Priv.S, virt=None, **fields):
        virt = self.g_mode != GMode.BARE if virt is None else virt
        return Context(
            enclave=fields.pop("enclave", 0), virt=virt, priv=priv, s1_mode=self.s1_mode,
            s1_root=self.stage1.root_ppn if self.stage1 else 0, g_mode=self.g_mode,
            g_root=self.gstage.root_ppn if self.gstage else 0, **fields)


@pytest.fixture
def world():
    return World
