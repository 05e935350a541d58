  .option arch, +v

  .section .text.init, "ax", @progbits
  .globl _start
_start:
  la sp, stack_top
  la t0, trap_entry
  csrw mtvec, t0
  csrw medeleg, zero
  csrw mideleg, zero
  li t0, (1 << 9) | (1 << 13)
  csrs mstatus, t0

  # open all of memory to S and U
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0

  call main

  # report to the host: (code << 1) | 1
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  .section .text, "ax", @progbits

# vec_setup(vl, vtype, offsets): index vector into v16, data group v8
  .globl vec_setup
vec_setup:
  vsetvl t0, a0, a1
  vle64.v v16, (a2)
  vmv.v.i v8, 0
  ret

# enter_case(base, pc, mpp, count): run the probe at pc, come back here on its trap
  .globl enter_case
enter_case:
  la t0, m_context
  sd ra, 0(t0)
  sd sp, 8(t0)
  sd s0, 16(t0)
  sd s1, 24(t0)
  sd s2, 32(t0)
  sd s3, 40(t0)
  sd s4, 48(t0)
  sd s5, 56(t0)
  sd s6, 64(t0)
  sd s7, 72(t0)
  sd s8, 80(t0)
  sd s9, 88(t0)
  sd s10, 96(t0)
  sd s11, 104(t0)
  li t0, 3 << 11
  csrc mstatus, t0
  slli a2, a2, 11
  csrs mstatus, a2
  csrw mepc, a1
  sfence.vma
  mret

# every trap ends the case; vstart is read first so that the log shows it
  .align 2
  .globl trap_entry
trap_entry:
  csrr t0, vstart
  csrr t1, mcause
  csrr t2, mtval
  la t3, trap_record
  sd t0, 0(t3)
  sd t1, 8(t3)
  sd t2, 16(t3)
  csrw vstart, zero
  la t0, m_context
  ld ra, 0(t0)
  ld sp, 8(t0)
  ld s0, 16(t0)
  ld s1, 24(t0)
  ld s2, 32(t0)
  ld s3, 40(t0)
  ld s4, 48(t0)
  ld s5, 56(t0)
  ld s6, 64(t0)
  ld s7, 72(t0)
  ld s8, 80(t0)
  ld s9, 88(t0)
  ld s10, 96(t0)
  ld s11, 104(t0)
  ret

# probes, run in S or U mode; each vtest_ label is the instruction under test
  .section .text.probe, "ax", @progbits
  .align 12
  .globl vtest_luxei, vtest_loxei, vtest_suxei, vtest_soxei
  .globl vtest_ff8, vtest_ff16, vtest_ff32, vtest_ff64
vtest_luxei:
  vluxei64.v v8, (a0), v16
  ecall
vtest_loxei:
  vloxei64.v v8, (a0), v16
  ecall
vtest_suxei:
  vsuxei64.v v8, (a0), v16
  ecall
vtest_soxei:
  vsoxei64.v v8, (a0), v16
  ecall
# After a trim, a scalar load of the first element left out shows the fault that
# trimmed it, because the simulator reports no cause or tval for a trim.
vtest_ff8:
  vle8ff.v v8, (a0)
  csrr t1, vl
  bgeu t1, a3, 1f
  add t2, a0, t1
  lb t3, 0(t2)
1:
  ecall
vtest_ff16:
  vle16ff.v v8, (a0)
  csrr t1, vl
  bgeu t1, a3, 1f
  slli t2, t1, 1
  add t2, a0, t2
  lh t3, 0(t2)
1:
  ecall
vtest_ff32:
  vle32ff.v v8, (a0)
  csrr t1, vl
  bgeu t1, a3, 1f
  slli t2, t1, 2
  add t2, a0, t2
  lw t3, 0(t2)
1:
  ecall
vtest_ff64:
  vle64ff.v v8, (a0)
  csrr t1, vl
  bgeu t1, a3, 1f
  slli t2, t1, 3
  add t2, a0, t2
  ld t3, 0(t2)
1:
  ecall

  .section .bss
  .align 3
m_context:
  .skip 8 * 14
  .globl trap_record
trap_record:
  .skip 8 * 3

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
