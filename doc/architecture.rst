Chaco-VTLB microarchitecture
============================

Chaco-VTLB computes each translation once per page and shares it among every
element that touches the page. Elements hold a slot in an in-order scoreboard
from the cycle they are accepted until they are released, and the permission
check that turns a translation into a physical address or a fault is made
only at release. Everything runs on one clock with one asynchronous reset
domain. The behaviour at the ports is defined in the interface specification,
and this document describes how the block produces it.

::

      element port                                      context   fence
           |                                               |        |
           v                                               v        v
   +----------------+  lookups (4)  +-------------+   +----------------+
   | element front  |-------------->| vector TLB  |   | context and    |
   | end  E0 E1 E2  |               |  T1 T2      |   | fence control  |
   +----------------+               +-------------+   +----------------+
      | allocate       credits ^          | hit / miss   | generations,
      v                        |          v              | mark, kill
   +----------------+  slot   +--------------------+     |
   | element-order  |<--------| miss tracker  (M)  |<----+
   | fault unit     | writes, |  16 entries        |
   | scoreboard 64  | resolve +--------------------+
   +----------------+   grant   |  lookup ^    | walk  ^ result
      |        |                v         |    v       |
      v        v          +-----------+   +-------------+
    result   fault        | shared TLB|   | page walker |<--> memory port
                          +-----------+   | 8 slots, WC |
                                          +-------------+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - unit
     - module
     - job
   * - element front end
     - ``cvt_elem_frontend``
     - accepts beats, checks canonical form and the bare limit, splits
       straddling elements, groups lanes by 4 KiB page, allocates scoreboard
       entries, issues up to four lookups a cycle, holds the credits, the
       tag to generation binding and the per-tag flush flags
   * - vector TLB
     - ``cvt_vtlb``
     - 32 entries, fully associative, four lookup ports, one fill port, tree
       pseudo-LRU
   * - shared TLB
     - ``cvt_stlb``
     - four single-port SRAM ways of 256 sets for 4 KiB pages, a 32-entry
       superpage array in flops, one lookup a cycle, two-cycle hit, and the
       fence sweep
   * - miss tracker
     - ``cvt_miss_tracker``
     - 16 entries keyed by 4 KiB VPN and generation; merges misses,
       sequences shared TLB lookups and walks, resolves pages, fills both
       TLBs and sends the kill mask
   * - page walker
     - ``cvt_page_walker``
     - eight walk slots on one memory port, a 16-entry walk cache of
       non-leaf PTEs, PTE checks, A and D updates by compare-and-swap
   * - element-order fault unit
     - ``cvt_fault_unit``
     - 64-entry scoreboard ring, lane RAMs, in-order release, release check,
       lowest fault, squash, trim, trap window and flush, fault records and
       the D grant
   * - context and fence control
     - ``cvt_ctx_fence``
     - two generations, the context and fence ports, the mark cycle and the
       acknowledge

RAMs sit behind the ``cvt_ram_1rw`` and ``cvt_ram_1r1w`` wrappers. Shared
types and the configuration struct are in ``cvt_pkg``.

Main path
---------

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - stage
     - cycle
     - action
   * - E0
     - 0
     - beat accepted into the front end register
   * - E1
     - 1
     - canonical and bare checks, straddle split, pairwise compares of the
       page numbers of all lane parts
   * - E2
     - 2
     - longest lane run with at most four distinct pages chosen, slot
       numbers assigned, credit and ring check, scoreboard entry allocated,
       lane fields written to the lane RAMs, lookups registered
   * - T1
     - 3
     - vector TLB compare and hit select against the array as it was at the
       start of the cycle
   * - T2
     - 4
     - vector TLB response register. A hit writes its page slot resolved
       and returns its credit
   * - M
     - 5
     - a miss matches or allocates a tracker entry and writes its page slot
       pending, or resolved when it takes a translation at once
   * - R
     - 6
     - release check per lane and result register loaded, offered at the
       result port in cycle 7

The table follows a group that resolves at M. A group whose lookups all hit
is released in cycle 5, and a bare group in cycle 4. The lane RAM word of an
entry is read before its release (see Fault unit).

The front end compares the 4 KiB page numbers (``va[55:12]``) of every lane
part and takes lanes in index order while the distinct pages stay within
four. The lanes taken form one scoreboard entry with up to four page slots,
and every lane records which slot holds each of its parts. The rest of the
beat stays in E1 for the next cycle and the stages behind it hold. One more
beat can wait in a skid register beside E0, and ``elem_ready_o`` depends on
that register alone (and on a fence in progress), which keeps it off the E2
stall path. A lane whose first part fails the canonical or bare check
carries the fault in its lane fields and uses no slot. A failing second part
takes a slot that is resolved as a fault at allocation and never shares it
with a good page of the same number. A bare page resolves to the identity
(4 KiB page size) at E2 and makes no lookup. Lookups carry ``va[47:12]`` as
their VPN.

An instruction binds to the current generation at its first beat. After its
trap, trim or flush the front end allocates its later beats as all-squashed
entries that make no lookups and take no credits.

Credits
-------

The front end holds one credit per tracker entry (16 after reset). A lookup
group issues only when it has a credit for every lookup in it and the ring
has a free entry. A lookup takes its credit at E2. A T2 hit returns it in
cycle 4. The tracker registers its returns to keep the match off the credit
path, so a merge or a drop returns its credit in the cycle after M, and an
allocation keeps it until the cycle after its entry is freed. The tracker
therefore never meets a full table at M and the path from E2 to M never
stalls. An all-hit stream holds at most 12 credits in flight, so hits run at
full rate while up to four entries are busy.

Vector TLB
----------

A lookup registered out of E2 is compared in T1 against every entry as the
array stood at the start of the cycle, and its response is registered and
answered in T2 (cycle 4). A hit needs ``gen_tlb_ok`` for the lookup's
generation, a VPN match above the entry's page size and an ASID match unless
the entry is global. With hardware A/D update, a store lookup that finds an
entry with D clear reports a miss.

A fill is registered and written one cycle after the resolution that sent it,
to keep the overlap search off the resolve path. The fill first removes every
entry that overlaps it in its address space (in any address space, when
either is global), then takes an invalid entry or the tree pseudo-LRU victim.
A lookup compared before the fill lands misses and goes through the miss
tracker, which is correct and costs a few cycles. A fill that lands in the
fence mark cycle is dropped.

Miss tracker
------------

An entry holds the VPN, generation, store intent, the kept translation and
its store-OK flag, the shared TLB way of a D-clear hit, and one of these
states: lookup pending, lookup in flight, walk pending, walking, resolving,
waiting for the head. The M stage matches the up to four misses of the cycle
against the entries valid at the start of the cycle. The lookups of one
cycle come from one group and name distinct pages, so no two of them
allocate for one page, and a miss in a later group finds the entry that an
earlier one allocated.

.. list-table:: M-stage outcome for a miss
   :header-rows: 1
   :widths: 40 60

   * - matched entry
     - page slot written
   * - resolving in this cycle
     - resolved with the broadcast translation, except a store when the
       broadcast is not store-OK, which is written pending
   * - waiting for the head
     - resolved with the kept translation for a load, pending for a store
   * - any other state
     - pending
   * - none
     - pending on a newly allocated entry (lookup pending)

A store that matches an entry sets its store intent, whatever the entry's
state. Pending entries look up the shared TLB one a cycle, oldest first, with
the store intent as the lookup's access type. A hit is written into the entry,
which becomes resolving, and a miss makes it walk pending. The walker takes
walk pending entries oldest first, and its result is also written into the
entry. The oldest resolving entry resolves, one a cycle.

Resolution broadcasts ``res_trk``, the translation or fault, and
``store_ok``. The fault unit writes every load slot pending on the entry, and
every store slot only when ``store_ok`` is set. ``store_ok`` is computed when
the result is written into the entry, for the entry's generation. It is set
for a fault, for a translation with D set, in a build without hardware A/D
update, and for a translation that denies the store (W clear, or the U rule
failing for the generation's privilege and SUM). A translation that denies
the store resolves every slot, and the store fails its release check with
cause 15. In the same cycle the fill to the vector TLB is sent, and the fill
to the shared TLB too when the result came from a walk, provided the
generation is current and the translation is valid with A set. Faults are
never filled.

An entry that resolves store-OK is freed. An OK translation with D clear
that permits the store sends its entry to waiting for the head, keeping the
translation. A waiting entry is freed in a cycle where the fault unit
reports no slot pending on it (``trk_pending_i``, slot state at the start of
the cycle) and no miss at M matches it. When the grant names it, it goes
back to lookup pending and looks up the shared TLB again. Its store intent
is set, because the grant names only entries that a store lane waits on. A copy
with D set resolves it without a walk. Otherwise it walks, and the walk sets
D if the grant still names the entry when its leaf is checked.

A shared TLB store lookup that hits a 4 KiB entry with D clear reports a miss
with its way, and the fill after the walk reuses that way. The lookup after
the grant is there to find the D-clear copy that the entry's own first walk
filled. That fill is written in the cycle after the resolution. The grant acts
on the entry in that cycle at the earliest, so the lookup is issued a cycle
later and reads the set at least two cycles after the write. Every walk of an
entry thus follows a lookup made after the entry's previous fill. A later
entry for the same page and generation is allocated only after the earlier one
has resolved and been freed, so its lookup also reads the set after the
earlier fill. The other generation filled only while it was current, before
any instruction of the current generation was accepted. A 4 KiB fill therefore
never adds a second copy of a page beside one that its set already holds. Two
ways can still match one lookup when a global entry and a non-global entry of
another ASID share a VPN, which needs page tables that map a global page
differently in one address space, and the lowest way is then taken. The extra
lookup adds three cycles to a granted walk and takes one cycle of the array.
Because the lookup after the grant relies on the fill timing, an assertion at
the end of ``cvt_stlb`` checks that every fill is written in the cycle after
it is taken.

Page walker
-----------

Eight slots run independent walks on one memory port, with one request
outstanding per slot (the memory tag is the slot number) and round-robin
issue. A new walk looks up the walk cache for the deepest cached non-leaf PTE
of its address space and issues its first read on the next cycle. Non-leaf
PTEs read by a live walk of the current generation are written to the walk
cache. Each PTE is checked as it arrives. At a leaf that needs an update, the
slot checks permissions for its generation and sets A (and D when the
grant names its entry) by compare-and-swap. A lost race re-checks the returned
value. The result is held until the tracker accepts it.

Fault unit
----------

The scoreboard is a ring of 64 entries allocated at E2 in arrival order,
which is also instruction order because instructions arrive one after the
other. An entry holds the tag, generation, access type, flags, last-beat bit
and four page slots. A slot is unused, pending on a tracker entry, or
resolved with a translation or fault. Lane fields sit in one 1R1W RAM per
lane, written at E2 and read ahead of release. The head's word is read when
the head has none in hand, and the next entry's word is read while the head
waits, so a released head is followed at once. Only entries allocated before
the current cycle are read, so an entry is eligible for release two cycles
after allocation at the earliest and a lane RAM word is never read in the
cycle it is written.

The head entry is released when every slot its lanes use is resolved, or once
its lowest faulting lane and every lane below it are resolved, or at once if
its instruction has already faulted or been flushed. Release takes one entry
a cycle and stalls while the result register is held. The last entry of an
instruction also waits for a free fault record register. A T2 or M write can
still arrive for an entry released at once, and it is ignored because the
entry is no longer valid and the ring cannot wrap in the three cycles from
E2 to M.

The fault record of an instruction is loaded in the release of its last
entry, together with its last result group. ``fault_valid_o`` is held low
while that group is still in the result register, so the record is offered
only after the group has been transferred and both valids come from flops.

The grant names the tracker entry on which a store lane of the head entry is
pending, when every lower lane and that lane's first part (if the pending
part is the second) is resolved and passes the release check, and the head
entry is neither squashed nor flushed. The grant is registered, so it
reaches the tracker and the walker one cycle after its condition, and it is
dropped in the cycle after a store-OK resolution of its entry.

Trap window
-----------

A release that traps (a fault that is not a trim) sets ``trap_window_o``
from the next cycle, with the trapping tag held beside it, until the end of
the cycle in which that tag's record is accepted. While it is high, the fault
unit marks flushed every other tag that is open in the ring (first entry
allocated, last entry not yet released) or whose first entry is allocated in
that cycle, and reports every other tag as
squashed on ``tag_squash_o``. A flushed head entry is released at once with
every lane squashed, gets no grant, and the last entry loads a Flush record.

The fault unit learns of an instruction only at its first allocation, so the
front end keeps a flush flag per tag. The flag is set when a first beat is
accepted in a cycle in which the window is open, and in any cycle of the
window for a tag whose first beat has been accepted but which has no entry
yet. It is cleared when the tag's record is accepted. The front end sends
the flag with every allocation of the tag in the ``flush`` field of
``sb_alloc_t``, and also sets the field for a first entry allocated while the
window is open. Such an entry is allocated all-squashed, and the fault unit
marks its tag flushed whenever it arrives, even after the window has closed.

Context, fences and kills
-------------------------

Two generation registers each hold satp, privilege, SUM and MXR. A context
transfer writes the non-current generation and flips ``cur_gen`` for the
next cycle. The context and fence control keeps only the low ``asid_width``
bits of the satp ASID and of the fence's rs2 ASID and clears the bits above,
so the TLBs, the walk cache and the miss tracker compare ASIDs at full width
and agree on every ASID in a narrower build. ``gen_tlb_ok`` clears for the
non-current generation when both hold one ASID with a different root or
mode. ``gen_fill_ok`` is set for the current generation only.
``gen_release`` is high for a generation that is not current and has no
active tag, and the context port is ready exactly while it is high for the
non-current generation.

A fence is accepted in cycle A. Cycle A+1 is the mark cycle. In it the fence
control drives ``fence_mark`` with the command, the vector TLB, the superpage
array and the walk cache invalidate their covered entries, and the miss
tracker sends the kill mask. In the mark cycle no entry resolves, no walk
result or memory response is taken, no walk or shared TLB lookup starts, and
no walk cache or vector TLB entry is written. Fills that land in the mark
cycle were sent in the acceptance cycle. The vector TLB and the walk cache
drop them, the superpage array drops one that the fence covers, and a 4 KiB
shared TLB fill is written and then met by the clear that follows. After the
mark cycle the shared TLB clears its valid bits (one cycle for a flush-all,
one set for a VA form, 256 sets for an ASID form) while lookups wait and
fills are dropped, and ``fence_ack_o`` follows the last clear. The element
port is closed from A+1 until the acknowledge.

The kill mask carries one bit per tracker entry. It is raised in the mark
cycle for every entry whose generation's ASID the fence covers (every entry
when rs2 is x0), and in every cycle for the entries of a released generation.
The shared TLB drops an in-flight lookup of a killed entry. The walker marks
every walk of a killed entry stale, in its start pipeline, in a slot or
holding a result. A stale walk keeps its slot until its outstanding response
arrives, then frees it and delivers nothing, so the tracker needs no stale
bit. A killed entry returns to lookup pending after a fence, with its kept
translation and shared TLB way dropped, and is freed after a generation
release. Lookups of a released generation that reach M are dropped and their
credits returned.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - target
     - how the design meets it
   * - resident throughput
     - one entry of eight lanes a cycle from E2 to release, 12 credits in
       flight, a hitting group offered six cycles after its beat is accepted
   * - miss overlap
     - eight rounds of eight parallel leaf reads at 40 cycles, at most four
       cycles from a response to the slot's next request, about 370 cycles
   * - fence bound
     - a one-cycle mark and a sweep of 256 sets, no wait on walks, about 262
       cycles
   * - address-space switch
     - the write goes to the idle generation in one cycle and nothing drains
