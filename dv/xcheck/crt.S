# Start-up, the mode switch for one access and the access stubs

  .section .text.init, "ax"
  .globl _start
_start:
  la    sp, stack_top
  la    t0, trap_entry
  csrw  mtvec, t0
  csrw  mie, zero
  csrw  medeleg, zero
  csrw  mideleg, zero
  call  main
1:
  wfi
  j     1b

  .text

# xc_run(va, marker, entry) drops to the mode in mstatus.MPP at entry and
# comes back through the trap. The entry is an access stub for loads and
# stores, and the VA itself for fetches. It returns mcause in a0 and a1 as the
# access left it, so C sees a two-word struct.
  .globl xc_run
xc_run:
  addi  sp, sp, -128
  sd    ra, 0(sp)
  sd    s0, 8(sp)
  sd    s1, 16(sp)
  sd    s2, 24(sp)
  sd    s3, 32(sp)
  sd    s4, 40(sp)
  sd    s5, 48(sp)
  sd    s6, 56(sp)
  sd    s7, 64(sp)
  sd    s8, 72(sp)
  sd    s9, 80(sp)
  sd    s10, 88(sp)
  sd    s11, 96(sp)
  sd    gp, 104(sp)
  sd    tp, 112(sp)
  csrw  mscratch, sp
  csrw  mepc, a2
  mret

# Every trap comes here, the stub ecall as well as the fault under test
  .balign 4
trap_entry:
  csrr  sp, mscratch
  csrr  a0, mcause
  ld    ra, 0(sp)
  ld    s0, 8(sp)
  ld    s1, 16(sp)
  ld    s2, 24(sp)
  ld    s3, 32(sp)
  ld    s4, 40(sp)
  ld    s5, 48(sp)
  ld    s6, 56(sp)
  ld    s7, 64(sp)
  ld    s8, 72(sp)
  ld    s9, 80(sp)
  ld    s10, 88(sp)
  ld    s11, 96(sp)
  ld    gp, 104(sp)
  ld    tp, 112(sp)
  addi  sp, sp, 128
  ret

# Access stubs, run in S- or U-mode through the code mappings
  .section .stub, "ax"
  .globl xc_stub_load
  .globl xc_stub_store
xc_stub_load:
  ld    a1, 0(a0)
  ecall
xc_stub_store:
  sd    a1, 0(a0)
  ecall
