Chaco-VTLB interface specification
==================================

Chaco-VTLB translates the element addresses of RISC-V vector loads and stores
for a vector load-store unit. It accepts up to eight element virtual addresses
a cycle, translates them under Sv39 or Sv48 with 4 KiB, 64 KiB NAPOT, 2 MiB,
1 GiB and 512 GiB pages, and returns a physical address or a squash for every
element in element order, followed by one fault record per instruction. A
32-entry vector TLB, a 1,024-entry shared TLB with a 32-entry superpage array,
16 merged misses and eight parallel page walks sit behind the element port.
Faults are reported precisely at the lowest faulting element. Translation
follows the RISC-V privileged specification except where this document states
otherwise. Page tables and PTE memory are outside the block, behind the walker
memory port.

The block is ``cvt_top``. Its types and the configuration struct are in the
package ``cvt_pkg``, and every struct and field named here is declared there.

Configuration
-------------

``cvt_top`` takes one configuration parameter ``Cfg`` of type ``cvt_cfg_t``
and one type parameter per port struct. The type parameters default to the
package types of the same name (``elem_req_t``, ``result_t``, ``fault_t``,
``ctx_t``, ``fence_t``, ``mem_req_t``, ``mem_rsp_t``) and a replacement must
have the same fields.

.. list-table:: ``cvt_cfg_t`` fields (default ``CvtDefaultCfg``)
   :header-rows: 1
   :widths: 18 10 72

   * - field
     - default
     - meaning
   * - ``lanes``
     - 8
     - lanes of the element and result ports
   * - ``lookup_ports``
     - 4
     - distinct 4 KiB pages looked up per cycle
   * - ``vtlb_entries``
     - 32
     - vector TLB entries
   * - ``stlb_sets``, ``stlb_ways``
     - 256, 4
     - shared TLB geometry for 4 KiB pages
   * - ``sp_entries``
     - 32
     - shared TLB superpage entries
   * - ``trk_entries``
     - 16
     - miss tracker entries
   * - ``walk_slots``
     - 8
     - concurrent page walks, and memory requests outstanding
   * - ``wc_entries``
     - 16
     - walk cache entries
   * - ``sb_entries``
     - 64
     - scoreboard entries
   * - ``asid_width``
     - 16
     - ASID bits taken from the context and fence ports, at most 16. It
       must be at least the number of ASID bits that the hart implements,
       because two address spaces whose ASIDs differ only above it are
       treated as one
   * - ``sv48``
     - 1
     - build option: Sv48 translation
   * - ``napot``
     - 1
     - build option: Svnapot 64 KiB pages
   * - ``hw_ad``
     - 1
     - build option: hardware update of the A and D bits

The three build options can each be turned off. The sizes are fixed for every
shipped build and are reduced only for formal proofs (two lanes, four
entries). Port widths do not change with ``Cfg``: a smaller configuration uses
the low part of each field.

.. list-table:: Build options
   :header-rows: 1
   :widths: 15 85

   * - option off
     - effect at the ports
   * - ``sv48``
     - satp mode Sv48 at the context port is a protocol violation
   * - ``napot``
     - a PTE with N set is a reserved encoding and gives a page fault
   * - ``hw_ad``
     - the block never writes PTE memory. A leaf with A clear faults every
       access to it, and a leaf with D clear faults every store to it

Clock and ports
---------------

The block has one clock ``clk_i`` (333 MHz target) and one active-low reset
``rst_ni``, asserted asynchronously and released synchronously to ``clk_i``.
Every port except the fence acknowledge is a valid/ready handshake. A transfer
takes place in a cycle where valid and ready are both high at the rising edge.
Once valid is asserted, the sender must hold valid and the payload stable
until the transfer, and the block does the same on its outputs. The block's
ready outputs may depend on its state only, never combinationally on a valid
input of the same port.

.. list-table:: ``cvt_top`` ports
   :header-rows: 1
   :widths: 22 8 16 54

   * - port
     - dir
     - type
     - description
   * - ``clk_i``
     - in
     - ``logic``
     - clock
   * - ``rst_ni``
     - in
     - ``logic``
     - reset, active low
   * - ``elem_valid_i``, ``elem_ready_o``
     - in, out
     - ``logic``
     - element port handshake
   * - ``elem_i``
     - in
     - ``elem_req_t``
     - one beat of element addresses
   * - ``result_valid_o``, ``result_ready_i``
     - out, in
     - ``logic``
     - result port handshake
   * - ``result_o``
     - out
     - ``result_t``
     - one group of element results
   * - ``fault_valid_o``, ``fault_ready_i``
     - out, in
     - ``logic``
     - fault port handshake
   * - ``fault_o``
     - out
     - ``fault_t``
     - one record per instruction
   * - ``ctx_valid_i``, ``ctx_ready_o``
     - in, out
     - ``logic``
     - context port handshake
   * - ``ctx_i``
     - in
     - ``ctx_t``
     - satp, privilege, SUM and MXR
   * - ``fence_valid_i``, ``fence_ready_o``
     - in, out
     - ``logic``
     - SFENCE.VMA request handshake
   * - ``fence_i``
     - in
     - ``fence_t``
     - SFENCE.VMA operands
   * - ``fence_ack_o``
     - out
     - ``logic``
     - one-cycle pulse when a fence is complete
   * - ``mem_req_valid_o``, ``mem_req_ready_i``
     - out, in
     - ``logic``
     - walker memory request handshake
   * - ``mem_req_o``
     - out
     - ``mem_req_t``
     - PTE read or compare-and-swap
   * - ``mem_rsp_valid_i``, ``mem_rsp_ready_o``
     - in, out
     - ``logic``
     - walker memory response handshake
   * - ``mem_rsp_i``
     - in
     - ``mem_rsp_t``
     - PTE data and access error

Element port
~~~~~~~~~~~~

A beat carries up to eight elements of one instruction.

.. list-table:: ``elem_req_t``
   :header-rows: 1
   :widths: 15 15 70

   * - field
     - type
     - meaning
   * - ``tag``
     - ``tag_t`` (2 bits)
     - instruction tag
   * - ``store``
     - ``logic``
     - 1 for a store, 0 for a load
   * - ``fof``
     - ``logic``
     - fault-only-first load
   * - ``size``
     - 2 bits
     - element size: 0 is 1 byte, 1 is 2 bytes, 2 is 4 bytes, 3 is 8 bytes
   * - ``last``
     - ``logic``
     - last beat of the instruction
   * - ``lane[i]``
     - ``elem_lane_t``
     - lane ``i``, for ``i`` from 0 to 7

.. list-table:: ``elem_lane_t``
   :header-rows: 1
   :widths: 15 15 70

   * - field
     - type
     - meaning
   * - ``active``
     - ``logic``
     - the lane carries an element
   * - ``va``
     - ``va_t`` (64 bits)
     - virtual address of the element's first byte
   * - ``idx``
     - ``elem_idx_t`` (9 bits)
     - element index within the instruction, 0 to 511

Fields of an inactive lane are ignored. ``tag``, ``store``, ``fof`` and
``size`` must be the same in every beat of an instruction. The first beat of
an instruction is the first beat accepted after the previous instruction's
last beat (or after reset).

An element may have any alignment. An element whose bytes cross a 4 KiB
boundary straddles, and its two parts (the bytes below the boundary and the
bytes from it) are translated separately, even when both lie in one
superpage.

Address generator obligations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sender of the element port must keep these rules. Breaking one is a
protocol violation, and the block's behaviour is then undefined.

#. A beat holds elements of one instruction only.
#. The beats of an instruction are contiguous. The first beat of an
   instruction is sent only after the last beat of the previous instruction.
   Instruction age is therefore the order of first beats.
#. Only active (unmasked) elements are sent, and each active element of the
   instruction is sent exactly once.
#. Within an instruction, active lanes carry strictly increasing element
   indices in lane order, and every beat's indices are above those of the
   beat before. Inactive lanes may appear anywhere in a beat.
#. Every instruction ends with a beat that has ``last`` set. That beat may
   have no active lane, so the sender can end an instruction early with an
   empty last beat.
#. A tag is used by a first beat only if it has never been used since reset
   or its previous instruction's fault record was transferred in an earlier
   cycle. At most four instructions are in flight.
#. ``fof`` is set only for loads.
#. No element wraps past the top of the 64-bit address space.

Result port
~~~~~~~~~~~

Results come in groups. A group holds lanes of one instruction, taken from
one beat, and lane ``i`` of a group carries the element that arrived on lane
``i`` of that beat. A beat is returned as one group, or as several groups
when its lanes touch more than four distinct 4 KiB pages (each group then
holds a run of the beat's lanes, in lane order). Groups are sent in the order
their elements were accepted, across all instructions. Every active element
is answered in exactly one lane of exactly one group. A beat with no active
lane is returned as one group whose ``valid`` bits are all clear. Every field
of a lane without ``valid`` is zero, and a squashed lane carries only
``valid``, ``idx`` and ``squash``, with ``pa``, ``psize``, ``straddle``,
``pa2`` and ``psize2`` zero.

.. list-table:: ``result_t``
   :header-rows: 1
   :widths: 15 20 65

   * - field
     - type
     - meaning
   * - ``tag``
     - ``tag_t``
     - instruction tag
   * - ``lane[i]``
     - ``result_lane_t``
     - result for beat lane ``i``

.. list-table:: ``result_lane_t``
   :header-rows: 1
   :widths: 15 20 65

   * - field
     - type
     - meaning
   * - ``valid``
     - ``logic``
     - the lane carries an element result
   * - ``idx``
     - ``elem_idx_t``
     - element index, as received
   * - ``squash``
     - ``logic``
     - the element must not be performed, and the fields below are zero
   * - ``pa``
     - ``pa_t`` (56 bits)
     - physical address of the element's first byte
   * - ``psize``
     - ``pgsize_e``
     - page size of the first part
   * - ``straddle``
     - ``logic``
     - the element crosses a 4 KiB boundary
   * - ``pa2``
     - ``pa_t``
     - physical address of the first byte in the second page (zero without
       ``straddle``)
   * - ``psize2``
     - ``pgsize_e``
     - page size of the second part (zero without ``straddle``)

``pgsize_e`` encodes 4 KiB as 0, 64 KiB as 1, 2 MiB as 2, 1 GiB as 3 and
512 GiB as 4. A bare translation reports 4 KiB. An element is squashed when
it faults, when a lower element of its instruction faulted, or when its
instruction is flushed.

Fault port
~~~~~~~~~~

Exactly one record is sent per instruction, and records are sent in
instruction order. ``fault_valid_o`` is raised for a record only in a cycle
after the one in which the last result group of its instruction was
transferred, so a record never overtakes a result of its own instruction.

.. list-table:: ``fault_t``
   :header-rows: 1
   :widths: 15 20 65

   * - field
     - type
     - meaning
   * - ``tag``
     - ``tag_t``
     - instruction tag
   * - ``outcome``
     - ``outcome_e``
     - ``OutcomeComplete`` (0), ``OutcomeTrap`` (1), ``OutcomeTrim`` (2),
       ``OutcomeFlush`` (3)
   * - ``cause``
     - ``cause_e``
     - exception cause
   * - ``tval``
     - ``va_t``
     - faulting virtual address
   * - ``idx``
     - ``elem_idx_t``
     - vstart for a trap, new vl for a trim

.. list-table:: Fault record contents
   :header-rows: 1
   :widths: 15 20 25 40

   * - outcome
     - ``cause``
     - ``tval``
     - ``idx``
   * - Complete
     - 0
     - 0
     - 0
   * - Trap
     - 5, 7, 13 or 15
     - see Faults
     - index of the faulting element (vstart)
   * - Trim
     - cause of the trimming fault
     - tval of the trimming fault
     - index of the faulting element (new vl)
   * - Flush
     - 0
     - 0
     - 0

Context port
~~~~~~~~~~~~

.. list-table:: ``ctx_t``
   :header-rows: 1
   :widths: 15 20 65

   * - field
     - type
     - meaning
   * - ``mode``
     - ``satp_mode_e``
     - ``SatpBare`` (0), ``SatpSv39`` (8) or ``SatpSv48`` (9)
   * - ``asid``
     - ``asid_t`` (16 bits)
     - satp.ASID. Bits at and above ``asid_width`` are ignored
   * - ``root_ppn``
     - ``ppn_t`` (44 bits)
     - satp.PPN of the root page table
   * - ``priv``
     - ``priv_e``
     - effective privilege of data accesses: ``PrivU`` (0), ``PrivS`` (1),
       ``PrivM`` (3)
   * - ``sum``
     - ``logic``
     - mstatus.SUM
   * - ``mxr``
     - ``logic``
     - mstatus.MXR

``ctx_ready_o`` is high exactly while the non-current generation has no
active instruction (see Context generations). Mode ``SatpSv57``, Sv48 with
the ``sv48`` option off, any other mode value, and privilege 2 are protocol
violations and are caught by an assertion.

Fence port
~~~~~~~~~~

.. list-table:: ``fence_t``
   :header-rows: 1
   :widths: 15 20 65

   * - field
     - type
     - meaning
   * - ``rs1_nz``
     - ``logic``
     - rs1 is not x0
   * - ``va``
     - ``va_t``
     - value of rs1
   * - ``rs2_nz``
     - ``logic``
     - rs2 is not x0
   * - ``asid``
     - ``asid_t``
     - value of rs2 (ASID). Bits at and above ``asid_width`` are ignored

``fence_ready_o`` is high while no fence is in progress. A fence is in
progress from the cycle after its acceptance up to and including the cycle
in which ``fence_ack_o`` pulses. ``fence_ack_o`` is high for exactly one cycle
per accepted fence.

Walker memory port
~~~~~~~~~~~~~~~~~~

.. list-table:: ``mem_req_t``
   :header-rows: 1
   :widths: 15 20 65

   * - field
     - type
     - meaning
   * - ``tag``
     - ``walk_tag_t`` (3 bits)
     - walk slot number
   * - ``op``
     - ``mem_op_e``
     - ``MemRead`` (0) or ``MemCas`` (1)
   * - ``addr``
     - ``pa_t``
     - PTE address, 8-byte aligned
   * - ``cmp``
     - ``pte_t`` (64 bits)
     - compare-and-swap: expected value
   * - ``swap``
     - ``pte_t``
     - compare-and-swap: new value

.. list-table:: ``mem_rsp_t``
   :header-rows: 1
   :widths: 15 20 65

   * - field
     - type
     - meaning
   * - ``tag``
     - ``walk_tag_t``
     - tag of the request answered
   * - ``data``
     - ``pte_t``
     - the PTE read, or for a compare-and-swap the value memory held before it
   * - ``err``
     - ``logic``
     - access error; ``data`` is ignored

Every request is an eight-byte access. A read returns the PTE at ``addr``. A
compare-and-swap writes ``swap`` to ``addr`` only if memory holds ``cmp``, as
one atomic action, and returns the old value in either case. A request with
``err`` in its response must not have changed memory. At most one request per
tag is outstanding, so at most eight are outstanding. The memory side may
answer them in any order and after any latency. ``mem_rsp_ready_o`` can be
low in any cycle, and the memory side must then hold its response.

Translation
-----------

Modes
~~~~~

An instruction is translated under the context of its generation (see
Context generations). Translation is bare when the generation's satp mode
is Bare or its privilege is M. Otherwise it is Sv39 or Sv48 as the mode says.

In bare translation the physical address is ``va[55:0]``. An element with any
of ``va[63:56]`` set raises an access fault. No permission is checked, no
lookup is made and no memory request is issued.

In Sv39 an address whose bits 63:39 are not all equal to bit 38 is
non-canonical, and in Sv48 one whose bits 63:48 are not all equal to bit 47.
A non-canonical address raises a page fault and makes no lookup or walk. Both
checks are made on each part of a straddling element.

Page walk
~~~~~~~~~

The walk follows the privileged specification with ``root_ppn`` as the root
and four levels for Sv48 or three for Sv39. A PTE is read at
``(ppn << 12) + vpn[level] * 8``. The walker may take upper levels from its
walk cache instead of memory. A PTE is a page fault if any of these holds:

.. list-table:: PTE checks
   :header-rows: 1
   :widths: 35 65

   * - condition
     - note
   * - V clear
     - any level
   * - W set and R clear
     - reserved encoding
   * - any of bits 60:54 set
     - reserved bits
   * - any of bits 62:61 set
     - Svpbmt is not implemented, so every PBMT value other than 0 is
       reserved, in leaf and non-leaf PTEs
   * - N set on a non-leaf PTE
     -
   * - N set on a leaf other than a level 0 leaf with PPN bits 3:0 equal to
       ``4'b1000``
     - the one NAPOT size implemented is 64 KiB; with ``napot`` off every N
       is reserved
   * - D, A or U set on a non-leaf PTE
     -
   * - a leaf above level 0 with any PPN bit below its page size set
     - misaligned superpage
   * - a non-leaf PTE at level 0
     -

A response with ``err`` set is an access fault. The leaf's page size follows
from its level: 4 KiB (level 0, or 64 KiB with N), 2 MiB (level 1), 1 GiB
(level 2) and 512 GiB (level 3, Sv48 only). The global bit of a translation is
the OR of G over every PTE of the walk.

A 64 KiB leaf read for one page is cached for its whole group of sixteen
pages, as the Svnapot chapter of the privileged specification allows. When
software leaves the sixteen PTEs of a group different, an element in the group
can therefore be translated, or fault, by any PTE of the group that held a
NAPOT leaf.

Release check
~~~~~~~~~~~~~

A translation is only checked against the element when the element is
released. Each part of an element is checked with the privilege, SUM and MXR
of the instruction's generation. The first part is checked before the second.

.. list-table:: Release check (a failure is a page fault)
   :header-rows: 1
   :widths: 15 85

   * - access
     - passes when
   * - load
     - (R, or X with MXR) and A and the U rule
   * - store
     - W and A and D and the U rule
   * - U rule
     - privilege U needs U set. Privilege S needs U clear, or SUM set.

A and D are tested in every build. With ``hw_ad`` built, a translation that
reaches release with A clear has failed the load check at the walk, and a
store only receives a translation with D clear when that translation denies
it the store (W clear, or the U rule fails). Either way the release check
reports the page fault.

Faults
------

.. list-table:: Causes
   :header-rows: 1
   :widths: 10 30 60

   * - cause
     - name
     - raised by
   * - 5
     - load access fault
     - a load part with an access error on a PTE access, or bits 63:56 set in
       bare translation
   * - 7
     - store access fault
     - the same for a store part
   * - 13
     - load page fault
     - a load part that is non-canonical, meets a PTE check, or fails the
       release check
   * - 15
     - store page fault
     - the same for a store part

.. list-table:: tval
   :header-rows: 1
   :widths: 45 55

   * - faulting part
     - ``tval``
   * - first part of any element
     - ``va`` of the element
   * - second part of a straddling element
     - address of the first byte in the second page,
       ``(va | 12'hfff) + 1``

The reported fault is that of the lowest-index faulting element of the
instruction, whichever of its walks finished first. For that element the first
part's fault is reported if both parts fault. Every lower active element is
returned with its physical addresses exactly once. The faulting element and
every later element of the instruction are squashed, including those in beats
accepted after the fault was found, and the later beats of the instruction
make no lookups. No fault of a higher element is ever reported, and no element
above a fault is waited for.

A trap sets ``idx`` to the faulting element's index, which is the vstart that
the trap reports.

For a fault-only-first load, a fault at element index 0 traps as above. A
fault at any other index trims instead: the record has outcome Trim with
``idx`` set to that index (the new vl) and the trimming fault's cause and
tval. A trim is not a trap and flushes nothing. Note that element index 0 is
meant, not the first active element, so a load whose element 0 is inactive
never traps.

Trap flush
~~~~~~~~~~

A trap opens a flush window. The window opens in the cycle after the
trapping element is released, which is the first cycle in which the result
group that carries the trapping element is offered at the result port. It
closes after the cycle in which the trap's fault record is accepted. These
instructions are flushed:

#. an instruction whose first beat is accepted in a cycle in which the
   window is open, the record's accept cycle included,
#. an instruction whose first beat was accepted earlier but that had no
   scoreboard entry yet when the window opened, because its first beat was
   still in the front end,
#. every other instruction that already holds a scoreboard entry when the
   window opens and whose record has not been sent.

Together these are every instruction younger than the trapping one whose
first beat is accepted no later than the record's accept cycle. An
instruction whose first beat is accepted in a later cycle is not flushed.

A flushed instruction gets no D update, makes no lookups from its later
beats, returns all of its elements squashed, and sends a record with outcome
Flush (cause, tval and idx zero). A miss that it already has may still walk
and set A. Because instructions are released in age order, a flushed
instruction has returned no physical address. Its beats must still be sent
up to and including the last beat.

Accessed and dirty bits
-----------------------

With ``hw_ad`` built the walker sets A and D by compare-and-swap on the leaf
PTE. The compare value is the PTE as last read, and the swap value is that
PTE with A, or A and D, set. No other write is ever made to memory.

A is set when the leaf passes the load check (R, or X with MXR, and the U
rule) for the instruction's generation. Because W without R is reserved,
every leaf that a store may use also passes it. A may be set for an element
that is later squashed, or whose instruction is later flushed, which the
privileged specification allows. A translation with A clear is never placed
in a TLB.

D is exact. D (with A) is set only when the leaf passes the store check (W
and the U rule) and the store element needing it is at the head of the
scoreboard with every lower element of its group resolved and passing its
release check (the grant). Unless software has changed the PTE in the
meantime (see Protocol model results), a store element that has received its
grant is released with a physical address, with one exception. The first
part of a straddling store can be granted and have D set while its second
part then faults, in which case the element is reported as faulting in its
second part. The two parts are separate accesses, so this matches a
misaligned store that is performed in two parts.

A translation with D clear that permits the store (W set and the U rule
passing for the instruction's generation) makes a store that misses on it
wait for its grant, while loads to the same page proceed with the D-clear
translation. A D-clear translation that denies the store answers the store at
once, and the store fails its release check with cause 15. D-clear
translations are placed in the TLBs. A store that finds such an entry treats
it as a miss and walks again. The translation from the walk that sets D
replaces the D-clear entry in both TLBs, so a later store to the page makes
no memory request while the shared TLB still holds the page. The fill is left
out, and a later store walks once more, when the walk's generation is no
longer current or a fence is sweeping the shared TLB as it resolves.

When the compare-and-swap finds memory changed (a lost race), the walker
checks the returned value as if it had just read it. It may then fault,
finish without an update, or try another compare-and-swap.

Without ``hw_ad`` the block writes no PTE. A leaf with A or D clear is
returned as a translation, and the release check faults every access with A
clear and every store with D clear. A load and a store to one such page
therefore get different outcomes even when they share a miss.

Context generations
-------------------

The block holds two generations, each with the full ``ctx_t`` contents, and
one of them is current. A context port transfer writes the non-current
generation and makes it current from the next cycle. An instruction binds at
its first beat to the generation current in that cycle, and all its elements
are translated and checked under that generation even after later context
writes. A first beat accepted in the same cycle as a context write binds to
the old generation.

A generation is active while an instruction bound to it has had its first
beat accepted and its fault record not yet transferred. A second context
write while an older instruction still runs under the non-current generation
waits for that instruction's fault record (see Context port).

Only the current generation places entries in the vector TLB, the shared TLB
and the walk cache. A non-current generation still translates its own
elements. When both generations hold the same ASID with a different root PPN
or mode, the non-current generation also matches no TLB or walk cache entry
and always walks. The current generation matches every entry of its ASID,
whichever root placed it. Software that reuses an ASID for other page tables
must therefore fence that ASID (or all) after the context write, and once
that fence is acknowledged each generation sees only translations from its
own page tables. When a non-current generation becomes inactive, every miss
and walk it still has is abandoned (a walk in memory completes and is
discarded).

Both generations reset to mode Bare, privilege M, ASID 0, root PPN 0, SUM 0
and MXR 0, with generation 0 current.

Fences
------

A fence is accepted when ``fence_valid_i`` and ``fence_ready_o`` are both
high. ``elem_ready_o`` is low from the cycle after acceptance until the
``fence_ack_o`` cycle inclusive, and can be high again in the cycle after the
pulse. An element beat accepted in the same cycle as the fence is ordered
before it.

.. list-table:: SFENCE.VMA forms
   :header-rows: 1
   :widths: 16 28 28 28

   * - form
     - TLB entries removed
     - walk cache entries removed
     - misses and walks restarted
   * - rs1 = x0, rs2 = x0
     - all
     - all
     - all
   * - rs1 = x0, rs2 = ASID
     - non-global of that ASID
     - non-global of that ASID
     - those of a generation holding that ASID
   * - rs1 = VA, rs2 = x0
     - those whose page contains VA, any ASID, global or not
     - those whose VA prefix matches VA
     - all
   * - rs1 = VA, rs2 = ASID
     - non-global ones whose page contains VA, of that ASID
     - non-global ones matching VA, of that ASID
     - those of a generation holding that ASID

"Contains VA" compares ``va[47:12]`` with the entry's VPN above its page size.
A restarted miss discards whatever its walk or shared TLB lookup returns,
places nothing in any TLB or the walk cache, and looks up and walks again
after the fence has removed the covered entries. Walks are covered by ASID
alone because a walk's page size is not known before its leaf, so a restarted
walk may end up on a page that the fence did not cover. Fences never wait for
walks. The acknowledge follows within 300 cycles of acceptance even with
eight walks outstanding and memory responses withheld.

Elements accepted before the fence (including the cycle of acceptance) may be
translated with state from before or after it. Elements accepted after the
acknowledge see only page-table state that was in memory when the fence was
accepted, or later. Without a covering fence, a change to a PTE in memory may
or may not be seen.

Concurrent requests
-------------------

.. list-table:: Requests that meet on one address or resource
   :header-rows: 1
   :widths: 35 65

   * - case
     - outcome
   * - two lanes or parts on one 4 KiB page in one group
     - one lookup; both use the same translation
   * - elements on one page in different groups or instructions of one
       generation
     - the later one hits or joins the earlier miss; at most one walk per
       page and generation is in flight, except for restarts
   * - a miss joining a miss that resolves in that cycle
     - the joining element takes the translation of that cycle. A store
       joining a D-clear translation that permits the store (``hw_ad``)
       waits for its grant instead
   * - a fence against an in-flight walk, shared TLB lookup or fill
     - a covered walk or lookup is discarded and restarted after the fence.
       A fill from a miss that resolved in the acceptance cycle is removed by
       the fence if covered. Nothing resolves in the cycle after acceptance,
       so a covered walk never fills a TLB or the walk cache
   * - a fence in the same cycle as an element beat
     - the beat is ordered before the fence
   * - a fence while a walk is between levels on a walk cache entry the
       fence removes
     - the walk is restarted and reads the upper levels from memory
   * - a fence and a context write in the same cycle
     - both take effect. The fence covers misses by the ASIDs that the
       generations hold in the cycle after acceptance
   * - a context write in the same cycle as a first beat
     - the beat binds to the old generation
   * - misses on one page in both generations
     - two separate misses and walks; each generation gets the translation
       from its own tables, and only the current one places entries
   * - a lost compare-and-swap race
     - the returned value is checked again as a fresh read (see Accessed and
       dirty bits)
   * - a load and a store of different instructions on one writable
       D-clear page
     - the load proceeds at once and the store waits for its grant, in
       either order of arrival
   * - element 5 faults before a slower miss of element 2 returns
     - the instruction waits for element 2. If it passes, it is returned and
       element 5 is reported, otherwise element 2 is reported
   * - two fences
     - the second is accepted no earlier than the cycle after the first
       acknowledge
   * - PTE memory changed by the memory side during a walk
     - the walk uses the values it read; the order is free
   * - a store waits on a D-clear page while its lower lane faults
     - the store is squashed, no D update is made, and the miss is freed
       once no slot waits on it

Reset
-----

The block has one reset domain. While ``rst_ni`` is low, every valid and
ready output (``elem_ready_o``, ``result_valid_o``, ``fault_valid_o``,
``ctx_ready_o``, ``fence_ready_o``, ``fence_ack_o``, ``mem_req_valid_o``,
``mem_rsp_ready_o``) is low. Reset clears every TLB, superpage and walk cache
valid bit, the miss tracker, the walk slots, the scoreboard, the credits, the
tags, the fence sequence and both generations (see Context generations).
RAM contents are not reset and are never used without a valid bit.

In the first cycle after ``rst_ni`` is released, ``elem_ready_o``,
``ctx_ready_o``, ``fence_ready_o`` and ``mem_rsp_ready_o`` are high. A reset in
mid-traffic discards every instruction in flight without a result or fault
record, and every tag is free after it. The memory side is expected to be
reset with the block. A memory response whose tag has no request outstanding
is accepted and dropped.

Performance targets
-------------------

No latency is promised at any port. The block meets these targets:

.. list-table:: Targets
   :header-rows: 1
   :widths: 22 78

   * - target
     - condition and figure
   * - resident throughput
     - at least 7.8 elements a cycle over 10,000 elements, with every page in
       the vector TLB, at most four pages per eight-element group and the
       result port always ready
   * - miss overlap
     - a 64-element gather to 64 distinct 4 KiB pages, missing both TLBs with
       upper levels in the walk cache and memory at a fixed 40-cycle
       latency, fully translated within 400 cycles
   * - fence bound
     - any SFENCE.VMA acknowledged within 300 cycles, with eight walks
       outstanding and memory responses withheld
   * - address-space switch
     - a satp write between two gathers costs at most four cycles of lost
       issue

Distinct pages are counted by 4 KiB page number, so a beat touching more than
four 4 KiB pages of one superpage takes two cycles, and an instruction of
fewer than 32 elements cannot reach the resident figure because four tags
are in flight at most. The resident target is measured with 4 KiB pages and
156 instructions of 64 elements followed by one of 16.

Software view
-------------

The block has no registers that software addresses. It is controlled through
its ports by the vector unit and the core, so it has no register header.

Protocol checks
---------------

Assertions in the block flag these protocol violations: a beat that breaks
an address generator obligation, an illegal mode or privilege at the context
port, and an input payload or valid that changes before its transfer. A
memory response whose tag has no request outstanding is not a violation and
is dropped.

Protocol model results
----------------------

The messages between scoreboard slots, miss tracker entries, the walker, the
TLBs and the fence control, and the miss tracker's merge and resolve
pipeline cycle by cycle, were model-checked at the smallest sizes at which
requests collide. The checks are that no translation is filled from a walk
or lookup that a fence covers, that no TLB or walk cache entry survives a
fence that covers it, that each generation sees only translations from its
own page tables once an ASID reused for other page tables has been fenced
after the context write,
that every waiting element is answered exactly once and eventually, that
fences are acknowledged, that credits are conserved, and that D is set only
for a store that is then performed. These rules were settled by that work:

#. A store to a page with W clear and D clear walked forever when only a
   translation with D set, or a fault, answered stores. The walk issued on
   the grant cannot set D, so the entry went back to waiting for the head. A
   translation that denies the store (W clear, or the U rule failing for the
   instruction's generation) is therefore store-OK, which means that it
   answers the stores waiting on its miss as well as the loads. The store
   then fails its release check with cause 15. Only a D-clear translation
   that permits the store keeps its stores waiting for the grant.
#. A waiting entry is freed only in a cycle where no slot is pending on it
   and no miss at M matches it. Without the second condition a store
   merging in that cycle is left pending on a free entry.
#. A miss that matches an entry in its resolve cycle takes the broadcast
   translation. Without this bypass the slot is left pending on a free
   entry.
#. In the cycle after fence acceptance nothing resolves and no walk result
   is taken. Without this stall a walk result held over acceptance fills a
   TLB after the fence has covered its walk.
#. Only the current generation fills, and a generation is released in the
   same cycle as the context write that rewrites it. Without either rule an
   old root's translation is filled under a recycled ASID or reaches a new
   instruction.
#. A fence can land between a granted store's D update and its release.
   When software changed the store's PTE before that fence, the store may be
   translated again under the new PTE and fault, leaving D set in the old
   PTE. This follows from the rule that an element accepted before a fence
   may use state from before or after it, and it needs a PTE change by
   software, so D stays exact for unchanged page tables.
#. A walk whose lookup was squashed before M still allocates a miss, walks
   and may set A. A is allowed to be set speculatively, and no D update can
   follow because no store is pending on the miss.
