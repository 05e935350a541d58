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

# run_probe(ops, base, stride, vtype, vl, vstart, word, mode): the instruction word is
# patched into a slot and run there. A supervisor probe runs in M mode with MPRV set and
# MPP = S (SUM as the mode says), so its accesses are translated as supervisor accesses
# while the code stays unmapped. A user probe drops to U mode at user_slot, whose page
# the program maps for U, and its ecall returns to probe_return.
  .globl run_probe
run_probe:
  la t0, probe_slot
  li t2, 2
  bne a7, t2, 1f
  la t0, user_slot
1:
  sw a6, 0(t0)
  fence.i
  vsetvli t1, zero, e8, m1, tu, mu
  vl1re8.v v0, (a0)
  addi t0, a0, 64
  vl8re8.v v16, (t0)
  addi t0, a0, 576
  vl8re8.v v8, (t0)
  vsetvl t1, a4, a3
  mv a0, a1
  mv a1, a2
  li t0, (3 << 11) | (1 << 18)
  csrc mstatus, t0
  beq a7, t2, enter_user
  li t0, (1 << 11) | (1 << 17)
  beqz a7, 2f
  li t1, 1 << 18
  or t0, t0, t1
2:
  csrs mstatus, t0
  csrw vstart, a5
  .balign 4
  .globl probe_slot
probe_slot:
  .word 0x00000013
  li t0, 1 << 17
  csrc mstatus, t0
probe_return:
  csrr a0, vl
  ret

enter_user:
  la t0, user_slot
  csrw mepc, t0
  csrw vstart, a5
  mret

  .balign 8
  .globl user_slot
user_slot:
  .word 0x00000013
  ecall

# dump_group(out): the data group v8 to v15 as it stands
  .globl dump_group
dump_group:
  vs8r.v v8, (a0)
  ret

# a trap records cause, tval and vstart and resumes after the probe instruction
  .align 2
  .globl trap_entry
trap_entry:
  # the ecall after user_slot
  csrr t1, mcause
  li t0, 8
  beq t1, t0, probe_return

  csrr t0, vstart
  csrr t2, mtval
  la t3, trap_record
  sd t0, 0(t3)
  sd t1, 8(t3)
  sd t2, 16(t3)
  li t0, 1
  sd t0, 24(t3)
  csrw vstart, zero
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

  .section .bss
  .align 3
  .globl trap_record
trap_record:
  .skip 8 * 4

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
