/* Machine-mode start-up, trap recorder and access probes of the cross-check harness */

#define CSR_MTVAL2 0x34b
#define CSR_MTINST 0x34a

#define RECORD_VALID 0
#define RECORD_CAUSE 8
#define RECORD_TVAL 16
#define RECORD_TVAL2 24
#define RECORD_TINST 32
#define RECORD_RECOVER 40
#define RECORD_T5 48

#define MSTATUS_MPP_M 0x1800
#define MSTATUS_MPV_SHIFT 39

  .section .text.start, "ax"
  .globl _start
_start:
  la sp, stack_top
  la t0, trap_entry
  csrw mtvec, t0
  la t0, trap_record
  csrw mscratch, t0
  csrw mie, zero
  csrw medeleg, zero
  csrw mideleg, zero

  # Whole address space readable, writable and executable from S and U
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  call harness_main
1:
  wfi
  j 1b

  .text
  .align 4
# Record every trap and resume at the probe's recovery point in M-mode
trap_entry:
  csrrw t6, mscratch, t6
  sd t5, RECORD_T5(t6)
  csrr t5, mcause
  sd t5, RECORD_CAUSE(t6)
  csrr t5, mtval
  sd t5, RECORD_TVAL(t6)
  csrr t5, CSR_MTVAL2
  sd t5, RECORD_TVAL2(t6)
  csrr t5, CSR_MTINST
  sd t5, RECORD_TINST(t6)
  li t5, 1
  sd t5, RECORD_VALID(t6)
  ld t5, RECORD_RECOVER(t6)
  csrw mepc, t5
  li t5, MSTATUS_MPP_M
  csrs mstatus, t5
  li t5, 1
  slli t5, t5, MSTATUS_MPV_SHIFT
  csrc mstatus, t5
  ld t5, RECORD_T5(t6)
  csrrw t6, mscratch, t6
  mret

# The emulator ignores software writes of mstatus.MPV, so a trap taken from
# M-mode is used to clear it after a probe that left V=1 behind.
  .globl clear_mpv
clear_mpv:
  la t0, trap_record
  la t1, 1f
  sd t1, RECORD_RECOVER(t0)
  ecall
1:
  ret

# uint64_t probe_data(uint64_t va, uint64_t mstatus, uint64_t kind, uint64_t value)
# kind: 0 load, 1 store, 2 AMO swap (all three under MPRV), 3 HLVX.WU, 4 HLV.D,
# 5 HSV.D. Nothing else in this routine may touch memory between the two
# mstatus writes, because MPRV translates every data access in between.
  .globl probe_data
probe_data:
  la t0, trap_record
  sd zero, RECORD_VALID(t0)
  la t1, probe_data_done
  sd t1, RECORD_RECOVER(t0)
  mv t3, a0
  li a0, 0
  csrr t2, mstatus
  li t4, 1
  beq a2, t4, probe_store
  li t4, 2
  beq a2, t4, probe_amo
  li t4, 3
  beq a2, t4, probe_hlvx
  li t4, 4
  beq a2, t4, probe_hlv
  li t4, 5
  beq a2, t4, probe_hsv
  csrw mstatus, a1
  ld a0, 0(t3)
  j probe_data_done
probe_store:
  csrw mstatus, a1
  sd a3, 0(t3)
  j probe_data_done
probe_amo:
  csrw mstatus, a1
  amoswap.d a0, a3, (t3)
  j probe_data_done
probe_hlvx:
  csrw mstatus, a1
  hlvx.wu a0, (t3)
  j probe_data_done
probe_hlv:
  csrw mstatus, a1
  hlv.d a0, (t3)
  j probe_data_done
probe_hsv:
  csrw mstatus, a1
  hsv.d a3, (t3)
probe_data_done:
  csrw mstatus, t2
  ret

# uint64_t probe_fetch(uint64_t va, uint64_t mstatus, uint64_t virt, uint64_t priv)
# Enters the mode in mstatus.MPP at va, or VS/VU through an sret from HS-mode
# when virt is set. The code placed at va sets a0 and executes ecall, and a
# fault lands in the trap recorder instead.
  .globl probe_fetch
probe_fetch:
  la t0, fetch_save
  sd ra, 0(t0)
  sd sp, 8(t0)
  sd gp, 16(t0)
  sd tp, 24(t0)
  sd s0, 32(t0)
  sd s1, 40(t0)
  sd s2, 48(t0)
  sd s3, 56(t0)
  sd s4, 64(t0)
  sd s5, 72(t0)
  sd s6, 80(t0)
  sd s7, 88(t0)
  sd s8, 96(t0)
  sd s9, 104(t0)
  sd s10, 112(t0)
  sd s11, 120(t0)
  csrr t1, mstatus
  sd t1, 128(t0)
  la t0, trap_record
  sd zero, RECORD_VALID(t0)
  la t1, probe_fetch_done
  sd t1, RECORD_RECOVER(t0)
  beqz a2, 1f
  la t1, enter_virtual
  csrw mepc, t1
  csrw mstatus, a1
  mv a1, a3
  mret
1:
  csrw mepc, a0
  csrw mstatus, a1
  li a0, -1
  mret

# HS-mode: a0 = target, a1 = privilege (1 for VS); sret with hstatus.SPV set
enter_virtual:
  csrw sepc, a0
  li t0, 0x100
  csrc sstatus, t0
  beqz a1, 2f
  csrs sstatus, t0
2:
  li t0, 0x80
  csrs hstatus, t0
  li a0, -1
  sret
probe_fetch_done:
  la t0, fetch_save
  ld ra, 0(t0)
  ld sp, 8(t0)
  ld gp, 16(t0)
  ld tp, 24(t0)
  ld s0, 32(t0)
  ld s1, 40(t0)
  ld s2, 48(t0)
  ld s3, 56(t0)
  ld s4, 64(t0)
  ld s5, 72(t0)
  ld s6, 80(t0)
  ld s7, 88(t0)
  ld s8, 96(t0)
  ld s9, 104(t0)
  ld s10, 112(t0)
  ld s11, 120(t0)
  ld t1, 128(t0)
  csrw mstatus, t1
  ret

  .data
  .align 3
  .globl trap_record
trap_record:
  .zero 64
fetch_save:
  .zero 144
