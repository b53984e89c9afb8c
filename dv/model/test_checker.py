"""Acceptance rule: fences, bumps, epoch tags, Svinval, NAPOT groups and shootdown completion."""

import pytest

from . import (FREE, Access, Allocator, Cause, EpochCounters, Fence, FenceKind, GMode, Model,
               OwnershipTable, PageSize, PortContext, Priv, Request, Response, S1Mode,
               owned_by, translate)
from .checker import shootdown_retired
from .conftest import World


def new_world(s1_mode=S1Mode.SV39, g_mode=GMode.BARE):
    model = Model(instances=2)
    world = World(s1_mode, g_mode, memory=model.memory)
    return model, world


def translation(paddr, owner=0, epoch=0, key=0, pbmt=0):
    return Response(paddr=paddr, key=key, pbmt=pbmt, tag_enclave=owner, tag_epoch=epoch)


def fault(cause, tval, enclave=0, epoch=0, gpa=None, implicit=False):
    return Response(fault=True, cause=cause, tval=tval, tag_enclave=enclave, tag_epoch=epoch,
                    gpa_valid=gpa is not None, gpa=gpa or 0, implicit=implicit)


def check(model, ctx, va, response, access=Access.LOAD, instance=0, accepted=None):
    port = PortContext(instance, ctx, model.now if accepted is None else accepted)
    model.now += 1
    return model.check_response(port, Request(va, access), response)


def test_remap_needs_fence():
    model, w = new_world()
    ctx = w.context(virt=False)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    w.stage1.map(0x1000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    model.now = 20
    assert check(model, ctx, 0x1008, translation(0x9000_0008))[0]
    assert check(model, ctx, 0x1008, translation(0x9100_0008))[0]
    ok, why = check(model, ctx, 0x1008, translation(0x9200_0008))
    assert not ok and "0x92000008" in why

    model.fence(0, Fence(FenceKind.SFENCE_VMA))
    model.now += 1
    assert not check(model, ctx, 0x1008, translation(0x9000_0008))[0]
    assert check(model, ctx, 0x1008, translation(0x9100_0008))[0]


def test_fault_from_an_old_state():
    model, w = new_world()
    ctx = w.context(virt=False)
    model.now = 5
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    assert check(model, ctx, 0x1000, fault(Cause.STORE_PAGE, 0x1000), Access.STORE)[0]
    assert not check(model, ctx, 0x1000, fault(Cause.LOAD_PAGE, 0x1000), Access.STORE)[0]
    assert not check(model, ctx, 0x1000, fault(Cause.STORE_PAGE, 0x1001), Access.STORE)[0]
    model.fence(0, Fence(FenceKind.SFENCE_VMA, addr=0x1000))
    model.now += 1
    assert not check(model, ctx, 0x1000, fault(Cause.STORE_PAGE, 0x1000), Access.STORE)[0]
    assert check(model, ctx, 0x1000, translation(0x9000_0000), Access.STORE)[0]


def test_fence_only_counts_once_done_before_acceptance():
    model, w = new_world()
    ctx = w.context(virt=False)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    w.stage1.map(0x1000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    model.now = 11
    handle = model.fence_issue(0, Fence(FenceKind.SFENCE_VMA))
    model.now = 12
    assert check(model, ctx, 0x1000, translation(0x9000_0000), accepted=11)[0]
    model.fence_done(0, handle, time=13)
    model.now = 14
    assert check(model, ctx, 0x1000, translation(0x9000_0000), accepted=12)[0]
    assert not check(model, ctx, 0x1000, translation(0x9000_0000), accepted=14)[0]
    assert check(model, ctx, 0x1000, translation(0x9000_0000), instance=1)[0]


def test_fence_issued_before_the_write_does_not_cover_it():
    model, w = new_world()
    ctx = w.context(virt=False)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    model.fence(0, Fence(FenceKind.SFENCE_VMA))
    model.now = 11
    w.stage1.map(0x1000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    model.now = 12
    assert check(model, ctx, 0x1000, translation(0x9000_0000))[0]


def test_address_fence_uses_stage1_leaf_size():
    model, w = new_world()
    ctx = w.context(virt=False)
    w.stage1.map(0x20_0000, 0x9020_0000, PageSize.SIZE_2M, "rw")
    w.stage1.map(0x60_0000, 0x9060_0000, PageSize.SIZE_2M, "rw")
    model.now = 10
    w.stage1.map(0x20_0000, 0x9040_0000, PageSize.SIZE_2M, "rw")
    w.stage1.map(0x60_0000, 0x9080_0000, PageSize.SIZE_2M, "rw")
    model.now = 20
    model.fence(0, Fence(FenceKind.SFENCE_VMA, addr=0x3F_F000))
    model.now = 21
    assert not check(model, ctx, 0x20_1000, translation(0x9020_1000))[0]
    assert check(model, ctx, 0x20_1000, translation(0x9040_1000))[0]
    assert check(model, ctx, 0x60_1000, translation(0x9060_1000))[0]


@pytest.mark.parametrize("fence_asid, glob, covered", [(5, False, True), (6, False, False),
                                                      (5, True, False), (None, True, True)])
def test_asid_fence(fence_asid, glob, covered):
    model, w = new_world()
    ctx = w.context(virt=False, asid=5)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw", glob=glob)
    model.now = 10
    w.stage1.map(0x1000, 0x9100_0000, PageSize.SIZE_4K, "rw", glob=glob)
    model.fence(0, Fence(FenceKind.SFENCE_VMA, asid_or_vmid=fence_asid), time=20)
    model.now = 21
    assert check(model, ctx, 0x1000, translation(0x9000_0000))[0] == (not covered)


@pytest.mark.parametrize("fence, covered", [
    (Fence(FenceKind.SFENCE_VMA, virt=False), False),
    (Fence(FenceKind.SFENCE_VMA, virt=True, vmid=3), True),
    (Fence(FenceKind.SFENCE_VMA, virt=True, vmid=4), False),
    (Fence(FenceKind.HFENCE_VVMA, vmid=3), True),
    (Fence(FenceKind.HFENCE_VVMA, vmid=4), False),
    (Fence(FenceKind.HFENCE_VVMA, vmid=3, addr=0x7000), True),
    (Fence(FenceKind.HFENCE_VVMA, vmid=3, addr=0x8000), False),
    (Fence(FenceKind.HFENCE_GVMA), True),
    (Fence(FenceKind.HFENCE_GVMA, asid_or_vmid=3), True),
    (Fence(FenceKind.HFENCE_GVMA, asid_or_vmid=2), False),
    (Fence(FenceKind.HFENCE_GVMA, addr=0x2_0000_3000 >> 2), True),
    (Fence(FenceKind.HFENCE_GVMA, addr=0x2_0000_4000 >> 2), False),
    (Fence(FenceKind.W_INVAL), False),
])
def test_virtualized_fences(fence, covered):
    model, w = new_world(S1Mode.SV39, GMode.SV39X4)
    ctx = w.context(virt=True, vmid=3)
    w.stage1.map(0x7000, 0x2_0000_3000, PageSize.SIZE_4K, "rw")
    w.gstage.map(0x2_0000_3000, 0x9000_0000, PageSize.SIZE_4K, "rw", user=True)
    model.now = 10
    w.gstage.map(0x2_0000_3000, 0x9100_0000, PageSize.SIZE_4K, "rw", user=True)
    model.fence(0, fence, time=20)
    model.now = 21
    assert check(model, ctx, 0x7000, translation(0x9000_0000))[0] == (not covered)
    assert check(model, ctx, 0x7000, translation(0x9100_0000))[0]


def test_svinval_sequence():
    model, w = new_world()
    ctx = w.context(virt=False)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    w.stage1.map(0x1000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    model.now = 20
    model.fence(0, Fence(FenceKind.SINVAL_VMA))
    model.now = 21
    assert check(model, ctx, 0x1000, translation(0x9000_0000))[0]
    model.fence(0, Fence(FenceKind.INVAL_IR))
    model.now = 22
    assert check(model, ctx, 0x1000, translation(0x9000_0000))[0]

    model.fence(0, Fence(FenceKind.W_INVAL))
    model.fence(0, Fence(FenceKind.SINVAL_VMA, addr=0x1000))
    model.now = 30
    assert check(model, ctx, 0x1000, translation(0x9000_0000))[0]
    model.fence(0, Fence(FenceKind.INVAL_IR), time=32)
    model.now = 33
    assert not check(model, ctx, 0x1000, translation(0x9000_0000))[0]
    assert check(model, ctx, 0x1000, translation(0x9100_0000))[0]


def test_napot_group_members_are_interchangeable():
    model, w = new_world()
    ctx = w.context(virt=False)
    w.stage1.map(0x10000, 0x9001_0000, PageSize.SIZE_64K, "rw")
    w.stage1.map(0x13000, 0x9203_0000, PageSize.SIZE_4K, "rw")
    model.fence(0, Fence(FenceKind.SFENCE_VMA), time=5)
    model.now = 6
    assert check(model, ctx, 0x13004, translation(0x9203_0004))[0]
    assert check(model, ctx, 0x13004, translation(0x9001_3004))[0]
    assert check(model, ctx, 0x15004, translation(0x9001_5004))[0]
    assert not check(model, ctx, 0x15004, translation(0x9203_5004))[0]


# Bumps and epoch tags
def ownership_world():
    model, w = new_world()
    own = OwnershipTable(model.memory, Allocator(0x9F00_0000, 1 << 20), 0x800)
    own.set_range(0x8000_0000, 1 << 26, owned_by(5))
    own.set_page(0x9000_0000, owned_by(5, 12))
    for instance in range(2):
        model.set_own_config(instance, own.config())
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rwx")
    return model, w, own


def test_reclaim_by_bump():
    model, w, own = ownership_world()
    ctx = w.context(virt=False, enclave=5)
    model.now = 10
    assert check(model, ctx, 0x1000, translation(0x9000_0000, owner=5, key=12))[0]
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, owner=5, key=13))[0]
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, owner=0, key=12))[0]

    model.now = 20
    own.set_page(0x9000_0000, owned_by(6, 3, ))
    model.now = 21
    assert check(model, ctx, 0x1000, translation(0x9000_0000, owner=5, key=12))[0]
    assert check(model, ctx, 0x1000, fault(Cause.LOAD_ACCESS, 0x1000, enclave=5))[0]

    model.epoch_bump(0, 5, time=30)
    model.now = 31
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, owner=5, epoch=1, key=12))[0]
    assert not check(model, ctx, 0x1000, fault(Cause.LOAD_ACCESS, 0x1000, enclave=5))[0]
    assert check(model, ctx, 0x1000, fault(Cause.LOAD_ACCESS, 0x1000, enclave=5, epoch=1))[0]
    assert check(model, ctx, 0x1000, translation(0x9000_0000, owner=5, key=12), instance=1)[0]


def test_bump_of_owner_kills_other_requesters():
    model, w, own = ownership_world()
    own.set_page(0x9000_0000, owned_by(7, 2, 1))
    ctx = w.context(virt=False, enclave=5)
    model.now = 10
    assert check(model, ctx, 0x1000, translation(0x9000_0000, owner=7, key=2))[0]
    own.set_page(0x9000_0000, owned_by(7, 2))
    model.now = 20
    model.epoch_bump(0, 3, time=20)
    model.now = 21
    assert check(model, ctx, 0x1000, translation(0x9000_0000, owner=7, key=2))[0]
    model.epoch_bump(0, 7, time=22)
    model.now = 23
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, owner=7, key=2, epoch=1))[0]
    assert check(model, ctx, 0x1000, fault(Cause.LOAD_ACCESS, 0x1000, enclave=5))[0]


def test_epoch_window_during_bump():
    model, w, own = ownership_world()
    ctx = w.context(virt=False, enclave=5)
    model.now = 10
    handle = model.bump_begin(0, 5)
    model.now = 12
    response = translation(0x9000_0000, owner=5, key=12)
    assert check(model, ctx, 0x1000, response, accepted=11)[0]
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 5, 1, 12), accepted=11)[0]
    model.bump_end(0, handle, time=13)
    model.now = 14
    assert not check(model, ctx, 0x1000, response, accepted=14)[0]
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 5, 1, 12), accepted=14)[0]
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, 5, 2, 12), accepted=14)[0]


def test_shootdown_done_and_outstanding():
    model, w, own = ownership_world()
    ctx = w.context(virt=False, enclave=5)
    model.now = 10
    for instance in range(2):
        assert check(model, ctx, 0x1000, translation(0x9000_0000, 5, 0, 12), instance=instance)[0]
    model.shootdown_begin(5, time=20)
    assert model.outstanding(0, 5) == 1 and model.outstanding(1) == 1
    model.shootdown_done(5, time=30)
    ok, why = model.check_done(5)
    assert not ok and "instance 0" in why and "instance 1" in why
    assert model.retire(0, 5, 0) and model.retire(1, 5, 0)
    assert model.check_done(5)[0]
    assert not model.retire(1, 5, 0)
    assert model.instances[1].counters.underflow
    model.now = 31
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, 5, 0, 12), accepted=31)[0]



def crossing_world():
    model, w, own = ownership_world()
    ctx = w.context(virt=False, enclave=5)
    model.now = 10
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 5, 0, 12))[0]
    first = model.shootdown_begin(5, [0], time=20)
    second = model.shootdown_begin(5, [0], time=21)
    return model, ctx, first, second


def test_crossing_shootdowns_rise_by_one_or_two():
    model, ctx, first, second = crossing_world()
    assert model.epoch_range(0, 5) == (1, 2)
    assert model.epochs_between(0, 5, 22, 22) == {0, 1, 2}
    model.shootdown_done(5, time=30, handles=first)
    assert model.epoch_range(0, 5) == (1, 2)
    assert model.epochs_between(0, 5, 31, 31) == {1, 2}
    assert not model.check_done(5)[0]
    assert model.unsettled(0) == []
    model.shootdown_done(5, time=31, handles=second)
    assert model.unsettled(0) == [5]
    with pytest.raises(ValueError):
        model.epoch(0, 5)


def test_one_bump_serves_both():
    model, ctx, first, second = crossing_world()
    model.shootdown_done(5, time=30)
    model.shootdown_done(5, time=31)
    assert not model.settle(0, 5, 0)[0] and not model.settle(0, 5, 3)[0]
    assert model.settle(0, 5, 1)[0]
    assert model.unsettled(0) == [] and model.epoch(0, 5) == 1
    assert model.instances[0].counters.readback(5) == 1 | 1 << 16
    assert model.epochs_between(0, 5, 40, 40) == {1}
    assert not model.check_done(5)[0]
    assert model.retire(0, 5, 0)
    assert model.check_done(5)[0]
    model.now = 40
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, 5, 2, 12), accepted=40)[0]
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 5, 1, 12), accepted=40)[0]


def test_two_bumps_for_crossing_shootdowns():
    model, ctx, first, second = crossing_world()
    model.shootdown_done(5, time=30)
    model.shootdown_done(5, time=31)
    assert model.settle(0, 5, 2)[0]
    assert model.epoch(0, 5) == 2
    assert model.instances[0].counters.readback(5) == 2 | 1 << 16
    assert model.epochs_between(0, 5, 40, 40) == {2}


def test_shootdowns_one_after_the_other_bump_twice():
    model, w, own = ownership_world()
    model.shootdown_begin(5, [0], time=20)
    model.shootdown_done(5, time=25)
    model.shootdown_begin(5, [0], time=26)
    model.shootdown_done(5, time=30)
    assert model.unsettled(0) == [] and model.epoch_range(0, 5) == (2, 2)
    assert model.epoch(0, 5) == 2

@pytest.mark.parametrize("tag, retired, current, expected", [
    (3, 3, 4, True), (2, 3, 4, True), (4, 3, 4, False),
    (3, 3, 6, True), (4, 3, 6, False), (5, 3, 6, False),
    (255, 255, 256, True), (0, 255, 256, False), (254, 255, 257, True), (0, 255, 257, False),
    (255, 256, 257, True), (0, 256, 257, True), (1, 256, 257, False),
    (130, 130, 300, True), (131, 130, 300, False)])
def test_shootdown_retires_its_epoch_and_older(tag, retired, current, expected):
    assert shootdown_retired(tag, retired, current) == expected


def retired_world(bumps):
    """Enclave 5 at instance 0 after some EPOCH_BUMPs, with an access of that epoch outstanding."""
    model, w, own = ownership_world()
    ctx = w.context(virt=False, enclave=5)
    for time in range(1, bumps + 1):
        model.epoch_bump(0, 5, time=time)
    model.now = bumps + 2
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 5, bumps % 256, 12))[0]
    return model, ctx


def test_done_after_later_local_bumps_keeps_the_new_epoch():
    # The part bumps 3 to 4, a load tagged 4 follows, and two EPOCH_BUMPs of the instance
    # make epoch 4 old before DONE. Only epoch 3 was retired by the shootdown.
    model, ctx = retired_world(3)
    handles = model.shootdown_begin(5, [0], time=10)
    handles[0][1].arrived = 12
    model.now = 18
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 5, 4, 12), accepted=18)[0]
    for begin in (20, 24):
        model.bump_end(0, model.bump_begin(0, 5, time=begin), time=begin + 2)
    model.shootdown_done(5, time=30, handles=handles)
    after = 30.5
    assert 4 not in model.epochs_between(0, 5, after, after)
    assert model.retired_bounds(0, handles[0][1]) == (3, 3)
    ok, why = model.check_done(5)
    assert not ok and "under epoch 3" in why and "under epoch 4" not in why
    assert model.retire(0, 5, 3)
    assert model.check_done(5)[0]
    assert model.settle(0, 5, 6)[0]
    assert model.check_done(5)[0]
    assert model.outstanding(0, 5) == 1


def test_done_fails_on_an_access_answered_before_the_command_arrived():
    model, ctx = retired_world(3)
    handles = model.shootdown_begin(5, [0], time=10)
    handle = handles[0][1]
    handle.arrived = 14
    model.shootdown_done(5, time=30, handles=handles)
    assert model.left_by_shootdown(0, handle, 3, 30.5, answered=6)
    assert not model.left_by_shootdown(0, handle, 4, 30.5, answered=20)
    assert not model.check_done(5)[0]


def test_done_at_the_wrap():
    model, ctx = retired_world(255)
    handles = model.shootdown_begin(5, [0], time=300)
    model.now = 305
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 5, 0, 12), accepted=305)[0]
    model.bump_end(0, model.bump_begin(0, 5, time=310), time=312)
    model.shootdown_done(5, time=320, handles=handles)
    assert model.settle(0, 5, 1)[0]
    ok, why = model.check_done(5)
    assert not ok and "under epoch 255" in why and "under epoch 0" not in why
    assert model.retire(0, 5, 255)
    assert model.check_done(5)[0]


def test_crossing_shootdowns_judged_once_the_count_is_known():
    # The second shootdown arrives at 24, after an access tagged 1 was answered at 22. Had
    # one bump served both, epoch 1 would be current, so the check waits for the count.
    model, ctx, first, second = crossing_world()
    handle = second[0][1]
    handle.arrived = 24
    model.now = 22
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 5, 1, 12), accepted=22)[0]
    model.shootdown_done(5, time=30, handles=first)
    model.shootdown_done(5, time=31, handles=second)
    assert not model.left_by_shootdown(0, handle, 1, 31.5, answered=23)
    assert model.settle(0, 5, 2)[0]
    assert model.left_by_shootdown(0, handle, 1, 31.5, answered=23)
    assert not model.left_by_shootdown(0, handle, 2, 31.5, answered=26)


def test_crossing_shootdown_acknowledged_before_the_other_arrived():
    model, ctx, first, second = crossing_world()
    first[0][1].acknowledged = 26
    second[0][1].arrived = 28
    model.shootdown_done(5, time=30, handles=first)
    model.shootdown_done(5, time=31, handles=second)
    assert model.retired_bounds(0, second[0][1]) == (1, 1)
    assert model.settle(0, 5, 2)[0]
    assert model.left_by_shootdown(0, second[0][1], 1, 31.5)


@pytest.mark.parametrize("local_begin, local_end, arrived, retired",
                         [(8, 14, None, 0), (5, 7, None, 1), (8, 13, 12, 0), (8, 12, 12, 1)])
def test_done_with_a_local_bump_merged_or_before(local_begin, local_end, arrived, retired):
    # A bump whose end is recorded by the cycle in which the command arrived took effect
    # before it, so it cannot have served the shootdown.
    model, ctx = retired_world(0)
    bump = model.bump_begin(0, 5, time=local_begin)
    model.bump_end(0, bump, time=local_end)
    handles = model.shootdown_begin(5, [0], time=10)
    handles[0][1].arrived = arrived
    model.shootdown_done(5, time=30, handles=handles)
    model.settle(0, 5, 1 + retired)
    assert model.retired_bounds(0, handles[0][1])[0] == retired
    assert model.left_by_shootdown(0, handles[0][1], retired, 30.5)
    assert not model.left_by_shootdown(0, handles[0][1], retired + 1, 30.5)


def test_ownership_enable_without_bump_keeps_old_translation():
    model, w, own = ownership_world()
    model.set_own_config(0, own.config(enable=False))
    ctx = w.context(virt=False, enclave=0)
    own.set_range(0x8000_0000, 1 << 26, owned_by(0))
    model.now = 10
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 0, 0, 0))[0]
    model.set_own_config(0, own.config())
    model.now = 20
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 0, 0, 0))[0]
    assert check(model, ctx, 0x1000, fault(Cause.LOAD_ACCESS, 0x1000, enclave=0))[0]
    model.epoch_bump(0, 0, time=21)
    model.now = 22
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, 0, 1, 0))[0]


def test_guest_fault_fields():
    model, w = new_world(S1Mode.SV39, GMode.SV39X4)
    ctx = w.context(virt=True, priv=Priv.S)
    w.stage1.map(0x7000, 0x2_0000_3000, PageSize.SIZE_4K, "rw")
    model.fence(0, Fence(FenceKind.HFENCE_GVMA), time=1)
    model.fence(0, Fence(FenceKind.HFENCE_VVMA), time=1)
    model.now = 2
    expected = translate(model.memory, ctx, Request(0x7123))
    assert expected.gpa == 0x2_0000_3123
    assert check(model, ctx, 0x7123, fault(Cause.LOAD_GUEST_PAGE, 0x7123, gpa=0x2_0000_3123))[0]
    assert not check(model, ctx, 0x7123, fault(Cause.LOAD_GUEST_PAGE, 0x7123, gpa=0x2_0000_3000))[0]
    assert not check(model, ctx, 0x7123,
                     fault(Cause.LOAD_GUEST_PAGE, 0x7123, gpa=0x2_0000_3123, implicit=True))[0]
    assert not check(model, ctx, 0x7123, fault(Cause.LOAD_GUEST_PAGE, 0x7123))[0]


# Counters
def test_epoch_counters():
    counters = EpochCounters()
    counters.capture(5, 0)
    counters.capture(5, 0)
    assert counters.readback(5) == 0x0200
    assert counters.bump(5)
    assert counters.readback(5) == 0x02_00_01
    counters.capture(5, 1)
    counters.capture(5, 0)
    assert counters.readback(5) == 0x03_01_01
    assert counters.retire(5, 0) and counters.retire(5, 1)
    assert counters.readback(5) == 0x02_00_01
    assert counters.bump(5)
    assert counters.readback(5) == 0x02_00_02
    assert not counters.retire(5, 2)
    assert counters.underflow


def test_epoch_wrap_waits_for_previous():
    counters = EpochCounters()
    for _ in range(126):
        assert counters.bump(9)
    counters.capture(9, 126)
    assert counters.bump(9) and counters.epoch[9] == 127
    assert not counters.bump(9) and counters.epoch[9] == 127
    assert counters.retire(9, 126)
    assert counters.bump(9) and counters.epoch[9] == 128
    for _ in range(126):
        assert counters.bump(9)
    assert counters.epoch[9] == 254
    counters.capture(9, 254)
    assert counters.bump(9) and counters.epoch[9] == 255
    assert not counters.bump(9)
    assert counters.retire(9, 254)
    assert counters.bump(9) and counters.epoch[9] == 0


def test_only_half_way_bumps_wait():
    counters = EpochCounters()
    counters.capture(4, 0)
    for epoch in range(1, 128):
        assert counters.bump(4) and counters.epoch[4] == epoch
    assert counters.previous[4] == 1
    assert not counters.bump(4)


def test_outstanding_limit():
    counters = EpochCounters()
    for _ in range(234):
        counters.capture(1, 0)
    assert counters.accepting()
    counters.capture(2, 0)
    assert not counters.accepting()


def test_reset_forgets_old_states():
    model, w = new_world()
    ctx = w.context(virt=False)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    w.stage1.map(0x1000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    model.now = 20
    assert check(model, ctx, 0x1000, translation(0x9000_0000), instance=1)[0]
    model.reset_instance(1)
    model.now = 21
    assert not check(model, ctx, 0x1000, translation(0x9000_0000), instance=1)[0]
    assert check(model, ctx, 0x1000, translation(0x9100_0000), instance=1)[0]
    assert check(model, ctx, 0x1000, translation(0x9000_0000), instance=0)[0]


def test_own_entries_history():
    model, w, own = ownership_world()
    model.now = 10
    own.set_page(0x9000_0000, owned_by(6, 3))
    model.now = 20
    rows = list(model.own_entries(0, 0x9000_0123))
    assert rows[0][2].entry == owned_by(6, 3)
    assert any(row[2].entry == owned_by(5, 12) for row in rows[1:])
    newest = rows[0]
    assert list(model.own_entries(0, 0x9000_0123, floor=newest[0])) == [newest]


def test_wrap_with_outstanding_is_recorded():
    model, w, own = ownership_world()
    ctx = w.context(virt=False, enclave=5)
    for _ in range(254):
        model.epoch_bump(0, 5)
    model.now += 1
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 5, 254, 12))[0]
    model.epoch_bump(0, 5)
    assert not model.instances[0].errors
    model.epoch_bump(0, 5)
    assert model.instances[0].errors and "into epoch 0" in model.instances[0].errors[0]
    assert model.epoch(0, 5) == 0


def test_half_way_bump_with_outstanding_is_recorded():
    model, w, own = ownership_world()
    ctx = w.context(virt=False, enclave=5)
    for _ in range(126):
        model.epoch_bump(0, 5)
    model.now += 1
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 5, 126, 12))[0]
    model.epoch_bump(0, 5)
    assert not model.instances[0].errors
    model.epoch_bump(0, 5)
    assert model.instances[0].errors and "into epoch 128" in model.instances[0].errors[0]
    assert model.epoch(0, 5) == 128


def test_fragment_of_a_superpage():
    model, w = new_world()
    w.stage1.map(0x4000_0000, 0x8000_0000, PageSize.SIZE_1G, "rw")
    result = translate(model.memory, w.context(virt=False), Request(0x4123_4567))
    assert result.fragment(0x4123_4567) == (0x4000_0000, 0x8000_0000, 1 << 30)


def test_counter_overflow_is_sticky():
    counters = EpochCounters()
    for _ in range(256):
        counters.capture(3, 0)
    assert counters.overflow


# Walk progress: scoped staleness
def host_world(s1_mode=S1Mode.SV39, g_mode=GMode.BARE):
    model, w = new_world(s1_mode, g_mode)
    own = OwnershipTable(model.memory, Allocator(0x9F00_0000, 1 << 20), 0x800)
    own.set_range(0x8000_0000, 1 << 26, owned_by(0))
    own.set_page(0x9000_0000, owned_by(0, 1))
    own.set_page(0x9100_0000, owned_by(0, 2))
    for instance in range(2):
        model.set_own_config(instance, own.config())
    return model, w, own


def test_host_bump_keeps_host_walks():
    model, w, own = host_world()
    ctx = w.context(virt=False, enclave=0)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    w.stage1.map(0x1000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    model.epoch_bump(0, 0, time=20)
    model.now = 21
    assert check(model, ctx, 0x1008, translation(0x9000_0008, 0, 1, 1))[0]
    assert check(model, ctx, 0x1008, translation(0x9100_0008, 0, 1, 2))[0]
    model.fence(0, Fence(FenceKind.SFENCE_VMA), time=22)
    model.now = 23
    assert not check(model, ctx, 0x1008, translation(0x9000_0008, 0, 1, 1))[0]


def test_host_bump_orders_the_data_page_check():
    model, w, own = host_world()
    ctx = w.context(virt=False, enclave=0)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    own.set_page(0x9000_0000, owned_by(0, 7))
    model.now = 11
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 0, 0, 1))[0]
    model.epoch_bump(0, 0, time=20)
    model.now = 21
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, 0, 1, 1))[0]
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 0, 1, 7))[0]

    # Tables as they were before the bump, data page checked after it
    w.stage1.map(0x1000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    model.now = 30
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 0, 1, 7))[0]
    assert check(model, ctx, 0x1000, translation(0x9100_0000, 0, 1, 2))[0]
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, 0, 1, 1))[0]


def test_host_page_handed_to_an_enclave():
    model, w, own = host_world()
    ctx = w.context(virt=False, enclave=0)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    own.set_page(0x9000_0000, owned_by(5, 9))
    model.epoch_bump(0, 0, time=20)
    model.now = 21
    ok, why = check(model, ctx, 0x1000, translation(0x9000_0000, 0, 1, 1))
    assert not ok and "denies" in why
    assert check(model, ctx, 0x1000, fault(Cause.LOAD_ACCESS, 0x1000, enclave=0, epoch=1))[0]
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 0, 0, 1), instance=1)[0]


def test_host_table_page_changing_hands():
    model, w, own = host_world()
    ctx = w.context(virt=False, enclave=0)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    leaf_table = w.stage1.pte_address(0x1000, 0) & ~0xFFF
    model.now = 10
    own.set_page(leaf_table, owned_by(5, 3))
    model.epoch_bump(0, 0, time=20)
    model.now = 21
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 0, 1, 1))[0]
    assert check(model, ctx, 0x1000, fault(Cause.LOAD_ACCESS, 0x1000, enclave=0, epoch=1))[0]


def test_enclave_bump_restarts_only_its_own_walks():
    model, w, own = host_world()
    own.set_range(0x8000_0000, 1 << 26, owned_by(5, 5))
    own.set_page(0x9000_0000, owned_by(5, 1))
    own.set_page(0x9100_0000, owned_by(5, 2))
    enclave = w.context(virt=False, enclave=5, asid=1)
    host = w.context(virt=False, enclave=0, asid=2)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    w.stage1.map(0x2000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    w.stage1.map(0x1000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    model.epoch_bump(0, 5, time=20)
    model.now = 21
    assert not check(model, enclave, 0x1000, translation(0x9000_0000, 5, 1, 1))[0]
    assert check(model, enclave, 0x1000, translation(0x9100_0000, 5, 1, 2))[0]
    assert check(model, enclave, 0x1000, translation(0x9000_0000, 5, 0, 1), instance=1)[0]
    # The host's walk of a table page it does not own faults, whenever it was read
    assert check(model, host, 0x2000, fault(Cause.LOAD_ACCESS, 0x2000, enclave=0))[0]


def test_bump_of_another_enclave_keeps_walks():
    model, w, own = host_world()
    ctx = w.context(virt=False, enclave=0)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    w.stage1.map(0x1000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    model.epoch_bump(0, 5, time=20)
    model.now = 21
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 0, 0, 1))[0]
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, 0, 1, 1))[0]


def test_data_page_owner_bump_orders_the_check():
    model, w, own = host_world()
    own.set_page(0x9000_0000, owned_by(7, 4, 1))
    ctx = w.context(virt=False, enclave=0)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    w.stage1.map(0x1000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    own.set_page(0x9000_0000, owned_by(7, 4))
    model.epoch_bump(0, 7, time=20)
    model.now = 21
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, 7, 1, 4))[0]
    assert check(model, ctx, 0x1000, fault(Cause.LOAD_ACCESS, 0x1000, enclave=0))[0]
    assert check(model, ctx, 0x1000, translation(0x9100_0000, 0, 0, 2))[0]


# Data-page checks that span a bump
@pytest.mark.parametrize("given_to, answer", [
    (None, fault(Cause.LOAD_ACCESS, 0x1000, enclave=0)),
    (owned_by(6, 3, 1), translation(0x9000_0000, 6, 0, 3)),
])
def test_check_naming_the_bumped_owner_is_sent_again(given_to, answer):
    model, w, own = host_world()
    own.set_page(0x9000_0000, owned_by(7, 4, 1))
    ctx = w.context(virt=False, enclave=0)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    old = translation(0x9000_0000, 7, 0, 4)
    own.set_page(0x9000_0000, given_to if given_to is not None else FREE)
    handle = model.bump_begin(0, 7, time=12)
    model.now = 14
    assert check(model, ctx, 0x1000, old, accepted=11)[0]
    model.bump_end(0, handle, time=16)
    model.now = 17
    assert not check(model, ctx, 0x1000, old, accepted=11)[0]
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, 7, 1, 4), accepted=11)[0]
    assert check(model, ctx, 0x1000, answer, accepted=11)[0]
    assert check(model, ctx, 0x1000, old, accepted=11, instance=1)[0]


def test_check_naming_another_owner_stands():
    model, w, own = host_world()
    own.set_page(0x9000_0000, owned_by(6, 3, 1))
    own.set_page(0x9100_0000, FREE)
    ctx = w.context(virt=False, enclave=0)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    w.stage1.map(0x2000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    # A free page may be handed out without a bump, and a check that found it free stands
    own.set_page(0x9100_0000, owned_by(6, 3, 1))
    model.epoch_bump(0, 7, time=12)
    model.now = 14
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 6, 0, 3), accepted=11)[0]
    assert check(model, ctx, 0x2000, fault(Cause.LOAD_ACCESS, 0x2000, enclave=0), accepted=11)[0]
    assert check(model, ctx, 0x2000, translation(0x9100_0000, 6, 0, 3), accepted=11)[0]


def test_check_of_a_bumped_requester_is_sent_again():
    model, w, own = ownership_world()
    own.set_page(0x9100_0000, owned_by(7, 2, 1))
    ctx = w.context(virt=False, enclave=5)
    w.stage1.map(0x2000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    old = translation(0x9100_0000, 7, 0, 2)
    own.set_page(0x9100_0000, owned_by(7, 2))
    handle = model.bump_begin(0, 5, time=12)
    model.now = 14
    assert check(model, ctx, 0x2000, old, accepted=11)[0]
    model.bump_end(0, handle, time=16)
    model.now = 17
    assert not check(model, ctx, 0x2000, old, accepted=11)[0]
    assert check(model, ctx, 0x2000, fault(Cause.LOAD_ACCESS, 0x2000, enclave=5, epoch=1),
                 accepted=11)[0]


def test_word_of_a_reused_array_is_never_an_answer():
    model, w, own = host_world()
    region = own.region_of(0x9000_0000)
    other = own.region_of(0x9400_0000)
    own.set_page(0x9000_0000, owned_by(5, 5, 1))
    array = own.tables[region]
    ctx = w.context(virt=False, enclave=0)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    own.set_uniform(region, owned_by(7, 7))
    model.epoch_bump(0, 5, time=12)
    own.set_table(other, table=array)
    own.set_page(0x9400_0000, owned_by(0, 3))
    model.now = 20
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 5, 0, 5), accepted=11,
                 instance=1)[0]
    assert not check(model, ctx, 0x1000, translation(0x9000_0000, 0, 0, 3), accepted=11)[0]
    assert check(model, ctx, 0x1000, fault(Cause.LOAD_ACCESS, 0x1000, enclave=0),
                 accepted=11)[0]


@pytest.mark.parametrize("fence, covered", [
    (Fence(FenceKind.SFENCE_VMA, asid_or_vmid=7), False),
    (Fence(FenceKind.SFENCE_VMA, asid_or_vmid=3), True),
    (Fence(FenceKind.HFENCE_GVMA, asid_or_vmid=9), False),
    (Fence(FenceKind.HFENCE_VVMA, vmid=9), False),
    (Fence(FenceKind.SFENCE_VMA, virt=True, vmid=9), False),
])
def test_fences_of_other_contexts_keep_walks(fence, covered):
    model, w, own = host_world()
    ctx = w.context(virt=False, enclave=0, asid=3)
    w.stage1.map(0x1000, 0x9000_0000, PageSize.SIZE_4K, "rw")
    model.now = 10
    w.stage1.map(0x1000, 0x9100_0000, PageSize.SIZE_4K, "rw")
    model.fence(0, fence, time=20)
    model.now = 21
    assert check(model, ctx, 0x1000, translation(0x9000_0000, 0, 0, 1))[0] == (not covered)
    assert check(model, ctx, 0x1000, translation(0x9100_0000, 0, 0, 2))[0]


def test_host_bump_keeps_guest_walks():
    model, w, own = host_world(S1Mode.SV39, GMode.SV39X4)
    own.set_range(0x8000_0000, 1 << 26, owned_by(0, 0, 2))
    ctx = w.context(virt=True, vmid=3, enclave=0)
    w.stage1.map(0x7000, 0x2_0000_3000, PageSize.SIZE_4K, "rw")
    w.gstage.map(0x2_0000_3000, 0x9000_0000, PageSize.SIZE_4K, "rw", user=True)
    model.now = 10
    w.gstage.map(0x2_0000_3000, 0x9100_0000, PageSize.SIZE_4K, "rw", user=True)
    model.epoch_bump(0, 0, time=20)
    model.now = 21
    assert check(model, ctx, 0x7000, translation(0x9000_0000, 0, 1, 1))[0]
    model.fence(0, Fence(FenceKind.HFENCE_GVMA, asid_or_vmid=3), time=22)
    model.now = 23
    assert not check(model, ctx, 0x7000, translation(0x9000_0000, 0, 1, 1))[0]
    assert check(model, ctx, 0x7000, translation(0x9100_0000, 0, 1, 2))[0]


def test_parked_wrap_does_not_hold_other_enclaves():
    counters = EpochCounters()
    for _ in range(126):
        assert counters.bump(5)
    counters.capture(5, 126)
    assert counters.bump(5)
    assert not counters.can_bump(5)
    for epoch in range(1, 200):
        assert counters.bump(6) and counters.epoch[6] == epoch
    assert counters.epoch[5] == 127 and not counters.bump(5)
    assert counters.retire(5, 126) and counters.bump(5)


@pytest.mark.parametrize("seen, ok", [(0, False), (1, True), (2, True), (3, False)])
def test_epoch_bump_may_serve_a_waiting_shootdown(seen, ok):
    model = Model(instances=2)
    handles = model.shootdown_begin(5, time=10)
    bump = model.bump_begin(0, 5, time=12)
    model.bump_end(0, bump, time=14)
    model.shootdown_done(5, time=20, handles=handles)
    assert model.epoch_range(0, 5) == (1, 2) and model.epoch_range(1, 5) == (1, 1)
    assert model.unsettled(0) == [5]
    assert model.settle(0, 5, seen)[0] == ok
    if ok:
        assert model.epoch(0, 5) == seen and model.epochs_between(0, 5, 30, 30) == {seen}


def test_epoch_bump_apart_from_a_shootdown_counts_alone():
    model = Model(instances=2)
    bump = model.bump_begin(0, 5, time=5)
    model.bump_end(0, bump, time=7)
    handles = model.shootdown_begin(5, time=10)
    model.shootdown_done(5, time=20, handles=handles)
    assert model.unsettled(0) == [] and model.epoch(0, 5) == 2


@pytest.mark.parametrize("s1_mode", [S1Mode.BARE, S1Mode.SV39, S1Mode.SV48])
@pytest.mark.parametrize("g_mode", [GMode.BARE, GMode.SV39X4])
@pytest.mark.parametrize("size", [PageSize.SIZE_4K, PageSize.SIZE_2M])
@pytest.mark.parametrize("enable", [True, False])
def test_data_check_agrees_with_the_walk(s1_mode, g_mode, size, enable):
    from .checker import _data_check
    from .ownership import own_lookup
    model, w = new_world(s1_mode, g_mode)
    own = OwnershipTable(model.memory, Allocator(0x9F00_0000, 1 << 20), 0x800)
    own.set_range(0x8000_0000, 1 << 26, owned_by(0, 3))
    own.set_page(0x9000_0000, owned_by(0, 1))
    config = own.config(enable)
    va = 0x4000_0000 if w.stage1 else 0x9000_0000
    if w.stage1:
        w.stage1.map(va, 0x9000_0000, size, "rwx")
    if w.gstage:
        w.gstage.map(0x9000_0000, 0x9000_0000, size, "rwx", user=True)
    ctx = w.context(virt=g_mode != GMode.BARE)
    request = Request(va + 0x10)
    result = translate(model.memory, ctx, request, config)
    assert result.ok
    answer = own_lookup(model.memory, config, result.paddr)
    assert _data_check(result, ctx, request, answer) == result
