Chaco-VTLB test plan
====================

Chaco-VTLB is verified at two levels. The top-level testbench drives
``cvt_tb_top`` from C++ and checks every result, fault record, memory request
and fence acknowledge against the transaction-level reference model, whose
page-table memory randomizes response latency and order. The four hardest
units have testbenches of their own, with their own reference models: the
element-order fault unit, the miss tracker, the page walker and the shared
TLB. Spike programs replayed through the top level give the independent check
of trap cause, tval and vstart.

Every test is self-checking and runs on a fixed seed, with assertions on and
from a random initial state. Expected values come from the model or from
Spike, never from the design.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 26 24 28

   * - testbench
     - design under test
     - builds
     - runs
   * - top level
     - ``cvt_top``
     - default, no hardware A/D update, no Sv48, no NAPOT, none of the three
       options, eight-bit ASID
     - directed tests on seed 1, ``random`` on seeds 0 to 11,
       ``random_long`` on seeds 21 to 23, five directed tests and ``random``
       on seeds 31 to 34 without hardware A/D update, the directed tests of
       each option build (see Build options) and ``random`` on two seeds of
       each, ``asid_width_ports`` with an eight-bit ASID, every case file
   * - fault unit
     - ``cvt_fault_unit``
     - default, no hardware A/D update
     - six seeds of each directed and random test
   * - miss tracker
     - ``cvt_miss_tracker``
     - default, no hardware A/D update
     - seeds 1 to 4
   * - page walker
     - ``cvt_page_walker``
     - default, no Sv48, no NAPOT, no hardware A/D update
     - seed 1
   * - shared TLB
     - ``cvt_stlb``
     - default
     - seed 1

Coverage
--------

``make coverage`` builds every testbench with line and branch coverage,
runs the list above, merges the counts and checks three things:

- At least 90% of the coverage points of the RTL files are hit, for lines and
  for branches separately, and for Chaco-VTLB and the vector load-store unit
  (``rtl/cvt_lsu_*.sv``) apart. Points are merged by source position, so a
  point counts as hit when any instance, build or test reaches it.
- Every exclusion in ``dv/coverage/exclusions.tsv`` gives its reason, still
  matches the source text it names, and removes at least one point.
- Every cover point in the tables below is reached at least once.

A cover point named ``cov_*`` is a cover property bound into ``cvt_top`` and
counted by the simulator. A cover point named after a unit (for example
``fault_unit: ring full``) is a counter that the unit testbench prints at the
end of its run. The fault unit and miss tracker testbenches also fail their
own run when one of their required counters stays at zero.

A top-level test that fails still contributes its counts, because the
coverage of a run is written when its model is torn down. The run summary
lists every test with its status, so a figure can always be traced to the
tests that produced it.

Build options
-------------

The top-level testbench is built once for each build in the table. The
reference model takes the same options, so a PTE with N set is a reserved
encoding in the builds without NAPOT, and an Sv48 context write is a protocol
violation in the builds without Sv48. Only the directed tests that depend on
a left-out option run on that build, beside the random test. Without Sv48,
``random`` writes one Sv48 context in mid-traffic, expects the design's
assertion and then resets the block. Without NAPOT, the 64 KiB groups and
stray N bits of its page tables must fault.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - build
     - binary
     - directed tests
   * - default
     - ``cvt_tb``
     - every test but ``sv48_context`` and ``napot_reserved``, which exist
       only in the builds without their option
   * - no hardware A/D update
     - ``cvt_tb_noad``
     - ``perm_faults``, ``review_noad_merge``, ``straddle_fault``,
       ``noncanonical_bare``, ``reset_traffic``
   * - no Sv48
     - ``cvt_tb_nosv48``
     - ``sv48_context``, ``noncanonical_bare``, ``perm_faults``
   * - no NAPOT
     - ``cvt_tb_nonapot``
     - ``napot_reserved``, ``perm_faults``
   * - none of the three
     - ``cvt_tb_minimal``
     - ``sv48_context``, ``napot_reserved``, ``perm_faults``,
       ``noncanonical_bare``, ``straddle_fault``, ``review_noad_merge``

Translation
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - 4 KiB translation under Sv39
     - ``random``, replay of ``sv39``
     - ``cov_page_4k``
   * - 64 KiB NAPOT pages
     - ``random``, replay of ``sv48_superpages``
     - ``cov_page_64k``
   * - 2 MiB and 1 GiB superpages
     - ``random``, replay of ``sv48_superpages``
     - ``cov_page_2m``, ``cov_page_1g``
   * - 512 GiB pages under Sv48
     - replay of ``sv48_superpages``, ``random``
     - ``cov_page_512g``, ``cov_sv48``
   * - an N bit is a reserved encoding in the builds without NAPOT
     - ``napot_reserved``, ``random``
     - ``cov_load_page_fault``, ``cov_store_page_fault``
   * - an Sv48 context write in the builds without Sv48 fires an assertion
     - ``sv48_context``, ``random``
     - none, the test fails unless ``ctx_mode_legal_a`` fires and no other
       assertion does
   * - bare translation and the bare address limit
     - ``noncanonical_bare``, replay of ``bare``
     - ``cov_bare``
   * - element straddling two pages
     - ``straddle_fault``
     - ``cov_straddle``
   * - four vector TLB hits in one cycle
     - ``throughput``
     - ``cov_vtlb_four_hits``
   * - more than four pages in a beat stall the address generator
     - ``throughput``, ``random``
     - ``cov_elem_stall``
   * - shared TLB hit for 4 KiB pages and for superpages
     - ``random``, shared TLB unit test
     - ``cov_stlb_hit``, ``cov_stlb_superpage_hit``,
       ``miss_tracker: shared tlb hit``
   * - misses merged on one page and generation
     - ``miss_overlap``, ``random``, miss tracker unit test
     - ``cov_merge``, ``miss_tracker: four merges in one cycle``
   * - miss tracker full
     - miss tracker unit test
     - ``miss_tracker: allocation takes the last free entry``
   * - eight walks outstanding on the memory port
     - ``miss_overlap``, ``fence_bound``
     - ``cov_memory_full``
   * - walk cache hit and levels, walker unit test
     - page walker unit test (``walk_cache_levels``)
     - ``page_walker: walks``
   * - memory access error on a walk
     - ``perm_faults``, ``random``
     - ``cov_memory_error``, ``cov_load_access_fault``,
       ``cov_store_access_fault``
   * - A and D update by compare-and-swap
     - ``random``, page walker unit test
     - ``cov_cas``, ``page_walker: cas``
   * - compare-and-swap that loses the race and retries
     - page walker unit test (``access_dirty``, ``random_grant``)
     - ``page_walker: lost``
   * - backpressure on the result, fault and memory ports
     - ``random``, fault unit test
     - ``cov_result_stall``, ``cov_fault_stall``, ``cov_mem_stall``,
       ``fault_unit: result stall``, ``fault_unit: fault stall``

Faults and ordering
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - page faults on loads and stores, every permission and PTE check
     - ``perm_faults``
     - ``cov_load_page_fault``, ``cov_store_page_fault``
   * - trap at element 0
     - ``perm_faults``, ``random``
     - ``cov_trap_first``
   * - trap above element 0, with every lower element delivered once
     - ``fault_order``, ``random``
     - ``cov_trap_above_first``, ``fault_unit: fault above pending``
   * - fault-only-first load trims vl
     - ``random``, replay of ``fof``
     - ``cov_trim``, ``fault_unit: trim``
   * - instruction without a fault completes
     - every test
     - ``cov_complete``
   * - results released in element order as soon as they are known
     - fault unit test
     - ``fault_unit: early release``
   * - scoreboard ring full
     - fault unit test
     - ``fault_unit: ring full``
   * - younger instructions flushed until the trap record moves
     - ``trap_flush_window``, ``review_store_after_trap``
     - ``cov_flush``, ``cov_trap_window_beat``,
       ``fault_unit: flush started in window``
   * - fault record follows its result groups
     - ``record_after_results``
     - ``cov_complete``

Contexts and fences
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - feature
     - test
     - cover point
   * - satp write while older instructions are in flight
     - ``satp_switch_walk``, ``address_switch``
     - ``cov_switch_busy``, ``cov_two_generations``
   * - both generations with one ASID and different roots
     - ``satp_same_asid``
     - ``cov_shared_asid``
   * - SFENCE.VMA, all four forms
     - ``fence_forms``, ``fence_bound``
     - ``cov_fence_all``, ``cov_fence_asid``, ``cov_fence_va``,
       ``cov_fence_va_asid``
   * - fence accepted while beats sit in E0, E1 and E2, and one cycle
       earlier or later, in every form
     - ``fence_front_end``
     - ``cov_fence_all``, ``cov_fence_asid``, ``cov_fence_va``,
       ``cov_fence_va_asid``
   * - context write in the cycle of a first beat, in the cycles around it, and
       while the first beat waits at the port behind a fence
     - ``context_first_beat``
     - ``cov_switch_busy``
   * - ASID bits above the configured width at the context and fence ports,
       and two roots under ASIDs that agree below the width
     - ``asid_width_ports``
     - ``cov_fence_asid``, ``cov_fence_va_asid``
   * - fence while misses are pending
     - ``fence_sweep``, ``random``
     - ``cov_fence_pending_miss``, ``cov_kill``
   * - fence with eight walks outstanding and responses withheld
     - ``fence_bound``
     - ``cov_fence_full_memory``
   * - a second fence offered in the mark cycle, the cycle after it and the
       acknowledge cycle of the first, with eight walks held in memory, for
       every pair of forms. It must be taken in the cycle after the first
       acknowledge, with ``fence_ready_o`` low until then, and both fences
       must meet the fence bound
     - ``fence_during_fence``
     - ``cov_fence_all``, ``cov_fence_asid``, ``cov_fence_va``,
       ``cov_fence_va_asid``, ``cov_fence_full_memory``
   * - walk response arriving in the mark cycle is held, then dropped and the walk reissued
     - ``fence_sweep``
     - ``cov_mark_response``, ``miss_tracker: walk result discarded, entry killed``
   * - reset under traffic
     - ``reset_traffic``, fault unit and miss tracker unit tests
     - ``cov_reset_traffic``, ``miss_tracker: reset in mid-traffic``

Corner cases of the specification
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - case
     - test
     - cover point
   * - an element straddling into a faulting page
     - ``straddle_fault``
     - ``cov_straddle``, ``fault_unit: second part fault``
   * - an ASID fence while a walk is between levels on a walk cache entry
       that the fence removes
     - ``fence_walk_cache``
     - ``cov_fence_asid``, ``cov_fence_pending_miss``
   * - a satp write while an older gather waits on a walk
     - ``satp_switch_walk``
     - ``cov_switch_busy``
   * - element 5 faulting before a slower miss on element 2 returns
     - ``fault_order``
     - ``cov_trap_above_first``
   * - global pages surviving an ASID fence
     - ``global_asid_fence``
     - ``cov_fence_asid``

Design review cases
-------------------

The findings are those of the design review, first and second review.

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - finding
     - test
     - cover point
   * - first review 1, load and store on a D-clear page
     - ``dgrant_load_store``
     - ``cov_grant``, ``miss_tracker: resolution of loads only, entry waits``
   * - first review 2, the D grant waits for lower lanes
     - ``dgrant_lower_lanes``
     - ``fault_unit: grant cycles``
   * - first review 3, credit taken at E2
     - miss tracker unit test
     - ``miss_tracker: allocation after credits ran out at e2, resolutions in every cycle to m``
   * - first review 4, fence in every cycle around a walk's last response
     - ``fence_sweep``, ``fence_walk_cache``
     - ``cov_mark_response``, ``miss_tracker: walk result held over the mark cycle``
   * - first review 5, one ASID with two roots
     - ``satp_same_asid``
     - ``cov_shared_asid``
   * - first review 6, satp write after an early-faulting gather
     - ``random``
     - ``miss_tracker: released in state walking``
   * - first review 7, second satp write waits and then lands
     - ``address_switch``
     - ``cov_two_generations``
   * - first review 8 and 9, superpage and short-instruction figures
     - ``throughput``
     - none, the figures are printed beside the target
   * - first review 11, release no earlier than two cycles after allocation
     - fault unit test
     - ``fault_unit: bare at alloc+2``
   * - first review 12, store after its D update walks no more
     - ``store_walk_count``, ``store_walk_count_cold``, shared TLB unit test
     - ``cov_stlb_fill_kept_way``, ``miss_tracker: stlb fill into kept way``
   * - second review 1, generation reuse with a leftover walk
     - ``review_gen_reuse``
     - ``miss_tracker: lookup dropped at m, generation released``
   * - second review 2, store joins a resolving load
     - ``review_store_resolving``
     - ``miss_tracker: store merged in the resolve cycle of a d-clear translation``
   * - second review 3, older generation and a recycled ASID
     - ``review_recycled_asid``
     - ``miss_tracker: translation resolved without fill, generation not current``
   * - second review 4, store merges as a waiting entry is freed
     - ``review_merge_freed``
     - ``miss_tracker: store matched a waiting entry in its free cycle``
   * - second review 5, load and store merged on a D-clear page without
       hardware A/D update
     - ``review_noad_merge`` (build without hardware A/D update)
     - ``cov_store_page_fault``
   * - second review 6, younger store after an older trap
     - ``review_store_after_trap``
     - ``cov_flush``
   * - first review 12 and second review 2, a store joins a load's miss in
       the 12 cycles around its resolve cycle, with the page's D-clear copy
       left in the shared TLB by an earlier gather and evicted from the
       vector TLB, so the granted look-up finds that copy
     - ``relookup_join_resolving``
     - ``cov_stlb_hit``, ``cov_grant``, ``cov_stlb_fill_kept_way``
   * - first review 1 and 12, a second store joins a miss that waits for the
       head behind a held gather, which is then let go 0, 4 or 8 cycles later
     - ``relookup_join_waiting``
     - ``cov_grant``, ``cov_stlb_fill_kept_way``
   * - second review 6, the leaf of a younger store's walk returns from two
       cycles before to four cycles after an older gather's trapping element
       is released, on a cold page and on a page with a D-clear copy
     - ``relookup_trap_race``
     - ``cov_flush``
   * - first review 12, a context write with the same satp and SUM toggled
       is accepted from four cycles before to six cycles after the leaf
       response of the D-setting walk, and the leaf reads of a later store
       are printed, because the walk's fill is left out when its generation
       is no longer current
     - ``relookup_context_sum``
     - ``cov_switch_busy``

Targets
-------

The four targets of the specification are measured by their own tests, which
fail when a target is missed: ``throughput`` (resident throughput),
``miss_overlap`` (miss overlap), ``fence_bound`` (fence bound) and
``address_switch`` (address-space switch).

``element_latency`` gives the load-store unit's block testbench the latency of
its translation model. It maps four pages, makes them resident with a load and
a store over all four, and then sends six single-beat instructions into the
idle block, one at a time: loads and stores of one lane, of eight lanes on one
page and of eight lanes on four pages. It prints one ``figure`` line with the
cycles from the acceptance of a beat to the offer and to the transfer of its
result group, and to the transfer of the fault record, and fails if the offer
latency differs between the beats. ``make test`` lists the line with the
other figures. The measured figure is 6 cycles to the offer and to the
transfer (the result port is always ready), and the record is transferred one
cycle after the group, 7 cycles after the beat.

Netlist checks
--------------

Three release checks run on the synthesized netlist before the layout and on
the routed netlist after it, as part of ``make pnr``. Each can also be run
alone on an existing netlist.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - check
     - synthesized netlist
     - routed netlist
   * - equivalence to the RTL
     - ``make equiv-synth``
     - ``make equiv-route``
   * - top-level tests
     - ``make netsim-synth``
     - ``make netsim-route``
   * - reset from unknown values
     - ``make xreset-synth``
     - ``make xreset-route``

The equivalence check proves the netlist equal to the RTL as synthesized, in
which the RAM wrappers of ``syn/ram`` replace the RAM models. Each
``fakeram_256x128`` and ``fakeregfile_64x64`` macro is compared at its pins
against the wrapper's instance, so the check covers the logic around the
macros but not their contents. Every power-up state of the netlist must act as
some power-up state of the RTL, and an unknown value of the RTL may take any
value, so the netlist must agree whichever it takes. Only a proof passes. A
difference, an undecided result or a run past its time budget fails.

The top-level testbench runs on the netlist through ``dv/netlist/cvt_tb_top.sv``,
which takes the place of ``dv/tb/cvt_tb_top.sv`` and connects the netlist's
flattened ports. The cell models are the platform's, and the macros are
simulated by the models in ``syn/models``. The read data of a single-port
macro in a write cycle, and of a register file read of the word written at the
same edge, is unknown, because the macro libraries do not give it.
Every directed test runs on seed 1, and ``random`` runs on seeds 0 to 3. Seeds
1 to 3 stall the result, fault and memory request ports at random, and seed 2
delays memory responses by 20 to 100 cycles.

The reset check (``dv/netlist/cvt_reset_tb.sv``) simulates the netlist in four
states, so every register and RAM word starts unknown. Every input but the
clock and reset is unknown while ``rst_ni`` is held low for four cycles. After
the release it sends a bare beat in the first cycle together with a context
write to Sv39, then a two-beat gather over 16 pages that walks, and a gather
that hits. The result port is stalled every third cycle, every memory read
returns a 1 GiB leaf three cycles later, and a flush-all fence ends the run.
The check fails when any of these holds:

- a valid or ready output, or ``fence_ack_o``, is unknown in any cycle,
- one of them is high during reset,
- ``elem_ready_o``, ``ctx_ready_o``, ``fence_ready_o`` or ``mem_rsp_ready_o``
  is not high in the first cycle after reset,
- the tag or operation of a memory request, or the tag or outcome of a fault
  record, is unknown while its valid is high,
- an instruction ends with an outcome other than Complete, or a fault record
  or the fence acknowledge does not arrive within 3,000 cycles.

Vector load-store unit
----------------------

The vector load-store unit (``cvt_lsu_top``) is verified alone by a block
testbench in ``dv/lsu_tb``. A thin wrapper, ``lsu_tb_top``, splits the port
structs into plain fields, and a C++ harness drives every port from models of
the block's neighbours. Expected values come from the transaction-level model
in ``dv/lsu_model``, which is written from the load-store unit interface
specification and the vector specification's chapter Vector Loads and Stores.
Every test runs on a fixed seed, from a random initial state, with assertions
on, and fails on a failed assertion, a mismatch, a protocol violation or a
cycle with no transfer for 4,000 cycles while work is pending.

Reference model
~~~~~~~~~~~~~~~

The model takes one decoded instruction, its mask, index and store data
registers, the old destination group, and a world of three maps: a page map
that translates each 4 KiB virtual page or faults it for loads and stores,
PMP deny ranges, and a set of lines whose every load returns an error. Faults
are therefore fixed by the maps. A field part is PMP-denied when any of its
bytes lies in a denied range, and a load part faults when its line is an error
line.

.. list-table:: Model results
   :header-rows: 1
   :widths: 24 76

   * - result
     - content
   * - fields
     - every active field with its segment, register row and byte, address,
       and parts split at line boundaries, each with its physical address
   * - reported fault
     - the lowest faulting field over all sources, ordered by field and, in a
       field, first part before second; within a part a wrapping field
       first, then translation, PMP deny and response error
   * - completion record
     - Complete, Trap or Trim with cause, tval and the segment, by the
       fault-only-first rule at segment granularity
   * - fields sent
     - the field indices the address generator must send: every active field,
       or the page leaders of a unit-stride form, below a wrapping field
   * - register bytes
     - for a load, the value of every body byte of fields below the fault,
       and the old value of every other byte of the group. Above a response
       error, a byte of a field that translates, passes the PMP and reads no
       error line may also hold the value at its own address
   * - memory writes
     - for a store, every byte of every field below the fault, in field
       order, and the first part of a field whose second part is PMP-denied
       as a byte that may be written
   * - D pages
     - the pages whose D a store must leave set, and those it may set, which
       add the pages above a PMP deny up to the next translation fault

Memory is sparse and byte-wide, and each byte holds a set of possible values,
so a byte that a store may or may not have written is carried forward. A load
checks each byte against the set, and the final memory is compared byte by
byte.

The register bytes follow the interface specification. An enabled byte of a
register write may carry only data that the load read for that byte's own
field, so the byte enables are cut at the lowest fault, counted by field index
(segment × NF + field), and every byte of a field at or above it keeps its old
value. The one exception is a response error. A row whose own load responses
were all transferred before the response with the error may hold, in the bytes
of fields above the error, the value at each field's own address, however late
the row is written. A byte of the faulting field, or of a field whose own
address faults, is never enabled.

Port models
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - port
     - model
   * - instruction, commit, kill
     - a core that dispatches a program of vector and scalar operations in
       order, commits the oldest instruction only when every older one
       retired without a trap or its trap was taken first, takes a trap by
       killing every younger instruction, and kills at random
   * - ordering
     - the core raises ``ord_clear_i`` of an instruction once every older
       scalar store performed; scalar loads wait for the hold rule on older
       vector stores, scalar stores for every older instruction to retire
   * - element, result, fault
     - a translation model with Chaco-VTLB's port protocol: result groups in
       element order with random latency and misses, split at more than four
       pages, an empty group for an empty last beat at random, fault records
       after the last group or as late as a test holds them,
       fault-only-first trims, the trap flush window, exact D setting and the
       tag reuse rule
   * - memory request, response
     - a data cache that accepts requests in order with back-pressure,
       answers loads after random latency in any order, posts stores, and
       answers every load of an error line with an error and random data
   * - PMP
     - answers the range of the previous cycle from the deny ranges
   * - operand request, data
     - answers in request order three or more cycles later, with
       back-pressure on both sides
   * - register write, completion
     - random back-pressure

Checks
~~~~~~

Each completion record is compared with the model once every older operation
in program order has been checked, so loads are checked against memory as it
stood at their place in the program. Memory starts from random values, the old
destination group of every load is random, and an error response carries
random data, so data left in a slot's buffer by an earlier instruction differs
from the values that the model allows. The harness also checks, as the
transfers happen:

- every valid and ready output, and ``ord_pending_o``, is low in reset, and
  the instruction port is ready with tag 0 in the first cycle after it,
- a payload offered at a handshake output is held until its transfer,
- tags follow ring order, and a tag is not reused by a first beat before the
  record of its previous instruction,
- beats keep the address generator obligations, carry the fields the model
  expects at the expected addresses, and a store sends none before commit,
- no first beat follows a kill before the records of the killed instructions
  that offered a beat, and nothing new of a killed instruction is offered,
- a completion record follows its translation record and the responses of
  its loads (a read is counted against a load when exactly one load in
  flight owns all its bytes), and no register write or beat of an
  instruction follows its completion record,
- register writes touch body bytes only, each row at most once,
- every enabled register byte holds the model's value for its field, or
  keeps its old value as above. A byte above a response error may hold the
  value at its own address only if every response of its row was taken before
  the cycle in which the error response was taken. A response counts for a
  row when every byte it carries belongs to the load's own fields and it
  carries a whole part of a field in that row, so a line that two loads in
  flight read alike counts for both. Loads that end with a
  trap, a trim or a flush are held to this rule, and so are the writes that a
  killed load made before its kill, which are compared with memory at the
  load's place in the program. A wrong register byte is reported and the run
  goes on, so that the cover points behind it are still reached,
- no memory request reaches a PMP-denied byte, writes only bytes that a store
  in flight may write, and leaves only while the instruction's ordering
  input has been high,
- ``ord_pending_o`` rises after a store's acceptance, is high for every
  accepted write, is low at its completion record, and is low for loads,
- load identifiers are unique among outstanding loads, and PMP ranges lie
  within one line,
- no memory request is first offered with a byte of field k or above in a
  cycle after a fault at field k of its instruction was reported, or in the
  same cycle unless that fault is a load response error. A translation record
  with Trap or Trim counts from its transfer, a PMP deny of a request of one
  part from its answer, a response error from its transfer (at the lowest
  field of its request) and a wrapping field from its acceptance. Requests
  are matched to instructions by their bytes, because the port carries no tag,
- unless the instruction is killed first, the mask, every store source row
  and every index register is requested exactly once and each group in
  increasing register order, an index register is requested again only after
  a fault was reported, and a tag is given again only once its previous
  instruction owes no operand request and has none outstanding.

A broken port rule fails the test without stopping it, so the run shows how
far the fault reaches.

A retired instruction may still owe operand requests when its program has
drained. Its tag is never given again in that run, so the requests are not
yet due. The run goes on until the instruction owes none, or until 100 cycles
have passed without an operand request or answer, and the requests not made
by then are printed and accepted. An instruction that ends owing requests
without a completion record still fails.

Tests
~~~~~

In the default configuration every directed test runs on seed 1.
``random``, ``random_faults`` and ``random_kill`` run on seeds 1 to 40,
``random_eager`` and ``random_reset`` on seeds 1 to 24, and ``random_long`` on
seeds 1 to 8. A random program holds 300
operations, about a quarter of them scalar, and ``random_long`` holds 3,000. ``model_check`` checks the model alone against worked examples.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - test
     - content
   * - ``unit_stride``
     - loads and stores of EEW 8 to 64, aligned, misaligned and across pages
   * - ``strided``
     - positive, negative, zero and page-sized strides
   * - ``indexed_unordered``, ``indexed_ordered``
     - every pair of index and data width, repeated indices, index values
       that sign extension would get wrong
   * - ``segments``
     - unit-stride, strided and indexed segment forms, NF 2 to 8
   * - ``fault_only_first``
     - trims at segments above 0, traps in segment 0, element 0 masked off,
       trims on a response error and a PMP deny
   * - ``whole_register``, ``mask_load_store``
     - the two forms as the dispatcher encodes them
   * - ``masks_vstart``
     - masks, vstart, evl 0, vstart at or above evl, all segments masked off
   * - ``fault_translation``, ``fault_pmp``, ``fault_response``,
       ``fault_wrap``
     - each fault source on every form, second parts included
   * - ``rows_before_record``
     - ordered gathers over two rows alternating with one-segment gathers of
       five fields, every row written before the completion record
   * - ``response_error_rows``
     - 32 runs of one load whose error line answers 12 to 47 cycles after
       the other lines (10 cycles), with a register port ready one cycle in
       ten: gathers of 8-byte fields over four rows with the error on field
       2, 9 or 20, and a strided segment load (NF 3) whose field 2 of segment
       3 lies alone on the error line. The test counts rows first offered
       after the error response with a byte above the error written, and rows
       above the error answered in or after the error cycle, and fails when
       either count is zero
   * - ``scalar_ordering``
     - scalar stores before vector accesses, scalar loads after vector
       stores
   * - ``latency_idle``
     - the load and store latency targets
   * - ``tval_refetch_kill``
     - ordered and unordered gathers whose field 7 is PMP-denied or
       answered with an error, with operand data 40 cycles after each
       request. Each gather, or a load older than it, is killed 1 to 40
       cycles after the index register is requested again for the tval.
       The killed gather must offer no completion record, and the
       instruction that next gets its tag must be accepted after the
       refetched register and the translation record are transferred. The
       same gathers also run without a kill
   * - ``random``, ``random_faults``
     - random programs of every form with back-pressure at every port, the
       second over faulting pages, PMP holes and error lines
   * - ``random_eager``
     - random programs over faults in which the core commits every
       instruction in the cycle after its acceptance, so a committed store
       behind a trap is performed or flushed
   * - ``random_kill``, ``random_reset``
     - random programs with kills and traps, and with four resets under
       traffic
   * - ``random_long``
     - long programs with faults and rare kills, committed at acceptance on
       odd seeds
   * - ``stale_fill``
     - a load fills a slot's data buffer with a known pattern, three small
       loads move the ring round, and a faulting load then takes the same tag
       and is checked for every byte at or above its fault. The cases are a
       page fault in a unit-stride load, a PMP deny in a segment load (NF 4),
       a response error in a unit-stride load, each as a trap and as a
       fault-only-first trim, a PMP deny in a strided load and a response
       error in an unordered gather. Every fault lies in the middle of a row.
       Each case prints the bytes at or above its fault that were written,
       and how many of them hold the fill pattern
   * - ``stale_late_request``
     - a 512-byte unit-stride load, with 1-cycle memory, whose first or third
       line returns an error while its higher lines are still requested.
       The test counts the requests of higher lines sent in or after the cycle
       in which the error response was taken, fails when there are none, and
       checks that none of their bytes is written
   * - ``resp_error_cut_lmul8``
     - ``vle16.v`` at LMUL 8 (256 fields, eight lines) with memory always
       ready and 1-cycle loads, the fourth line answered with an error. The
       line above the error may leave in the cycle of the error response, and
       no later one
   * - ``resp_error_cut_backpressure``
     - the same load in 12 runs with memory ready half the time, 1 to 6 cycle
       loads in any order, and the error on each of lines 1 to 6
   * - ``store_rows_after_record``, ``store_rows_nf4_to_8``
     - a masked segment store with v0 zero (NF 6, and NF 4 to 8), EEW 8, evl
       2, with the operand port ready in 15% of cycles and four loads behind
       it, so that the fourth load takes the store's tag. Every source row
       must be requested and answered before the tag is given again
   * - ``store_rows_evl0``, ``store_rows_vstart_at_evl``
     - the same with unmasked stores of evl 0, and with vstart at evl 2
   * - ``deny_held_load``, ``deny_held_store``
     - a strided access of one 8-byte field (base 0x4000213c, stride 0x40)
       that is split at a line, with its second part PMP-denied and an older
       scalar store that keeps the access's ordering input low for 60 cycles.
       No request with a byte of field 0 may be first offered in or after the
       cycle in which the deny of the second part is answered, and the access
       traps at field 0 with the PMP access cause and the second part's
       address as tval
   * - ``deny_lid_stall``
     - a strided load of 64 such fields with 40-cycle memory. The first
       part of field ``load_ids`` / 2 is the first read that must wait for a
       load identifier, its second part is denied, and the same checks apply
       at that field
   * - ``error_queue_stall``
     - 20 runs of the load of ``resp_error_cut_backpressure`` behind a
       four-line store. The memory port takes no request from the take of the
       error line's request until four cycles after its error response, and
       the younger load or the faulting load is killed after the error
       response, or the faulting load before it. No line above the error may
       be first offered after the error response
   * - ``index_after_record``, ``index_after_record_wrap``
     - an unordered gather of 64 fields over 8 index registers whose field 0
       is PMP-denied, with operand data 20 cycles after each request, so that
       the smaller configurations request part of the index group after the
       completion record. It must trap at field 0 with cause 5 and the
       field's address as tval. The second test then sends four loads, and
       the fourth gets the gather's tag, which must follow every index
       register's request and answer

Design review cases
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 36 54

   * - finding
     - test
     - case
   * - L1
     - ``l1_killed_gather_flush``, ``l1_pmp_trap_before_record``
     - a gather killed after its first beat whose slow walk traps, then a
       committed store and a load; a load that traps on a PMP deny while a
       later field walks slowly into a translation fault
   * - L2
     - ``l2_kill_unsent``, ``l2_kill_held_beat``, ``l2_kill_between_beats``,
       ``l2_no_active_field``
     - a store waiting for commit and three loads killed before any beat; a
       kill while the element port holds a beat; a kill in the cycle a
       middle beat is taken; instructions with no active field
   * - L3
     - ``l3_tag_reuse_in_flight``
     - kills with operand data in flight and register writes held, gathers
       that fault early with responses outstanding
   * - L4
     - ``l4_late_responses``
     - response error and PMP deny mid-gather with responses up to 120
       cycles late, and a trim
   * - L5
     - ``l5_coalesced_gather``
     - gathers and scatters of one line with permuted, repeated and masked
       indices
   * - L6
     - ``l6_segment_unpack_rate``
     - unit-stride segment loads and stores of NF 2, 3, 4 and 8 and EEW 8
       and 32, fields a cycle for each
   * - L7
     - ``l7_store_then_scalar_load``
     - vector store, then scalar loads and stores on the same line
   * - L8
     - ``l8_wrap_dclear_above``, ``l8_segment_store_fault``
     - a scatter with a wrapping field and a D-clear page above it; stores
       faulting inside a segment, with D of every page compared
   * - L9
     - ``l9_gather_index64_rate``
     - coalesced gathers with 64-bit indices, elements a cycle
   * - L10
     - ``l10_unit_rate_aligned``, ``l10_unit_rate_misaligned``
     - unit-stride loads and stores over 16 KiB, aligned and misaligned by
       3 bytes, bytes a cycle
   * - L11
     - ``l11_tval_refetch``
     - PMP deny and response error on strided and indexed fields, and on
       the second part of a split field
   * - L12
     - ``l12_reset_mid_traffic``
     - reset in mid-traffic, then an instruction in the first cycle after it
   * - L13
     - ``l13_strided_rate_20``
     - strided and indexed loads, every element in its own line, 20-cycle
       memory, elements a cycle
   * - L14
     - ``l14_element_rate_lmul8``
     - strided and indexed loads and stores at LMUL 8, elements a cycle

The rules that the ordering protocol models confirm are covered as follows.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - rule
     - test or check
   * - no first beat after a kill before the killed records
     - ``l1_killed_gather_flush``, and the first-beat check in every run
   * - the hold ends only in the cycle after the last record
     - the first-beat check, which needs the record in an earlier cycle
   * - a completion record waits for its translation record
     - ``l1_pmp_trap_before_record``, and the completion check in every run
   * - commit only when no older instruction can trap or be killed
     - the core model's commit rule, and ``random_eager`` for early commits
   * - a tag frees only after its record, responses and writes
     - ``l3_tag_reuse_in_flight``, ``rows_before_record``
   * - ``ord_clear_i`` held until retirement or kill
     - the core model, and the ordering check on every new request
   * - ``ord_pending_o`` falls in the cycle after the last write
     - ``l7_store_then_scalar_load``, and the check that a store's own bit
       is high when its write is accepted
   * - the second issue stage drops a request after a recorded fault
     - ``fault_pmp``, ``l4_late_responses``, and the check that every
       written byte belongs to a store field below its fault

The rate tests and ``latency_idle`` check the figures of the specification's
targets with the testbench's translation model in place of Chaco-VTLB, one run
for each width, form and direction, and print each figure. Under these
conditions the model is always ready and offers every result group 6 cycles
after its beat and the record in the cycle after the last group, as
``element_latency`` measures on Chaco-VTLB alone with every page resident. The
random tests keep latencies of 1 to 12 cycles with some 40-cycle misses, which
open more overlaps between instructions. The rate tests are a block-level
check, and the targets themselves are measured with Chaco-VTLB connected by
the system testbench.

Protocol model counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every run of ``MODEL_FAILS`` in ``make model`` ends with an error trace, the
sequence of messages or cycles that breaks a property once one rule is
removed. Each trace has a directed test that drives the same events at the
block's ports, where the design keeps the rule, and checks that the failure
does not happen. The traces were read from a run with two verifier threads.
The first error found depends on the threads, so another run can report
another trace of the same failure.

The model's instruction of one element is replayed as a one-field
instruction, and one of two elements as a strided access of two fields in two
lines, so that each element has a memory request of its own. A kill of
instructions that were never accepted, and the scalar accesses that it
squashes, have no event at the block's ports and are left out. Where a kill
must fall in the cycle of an event that the design times (a beat or a memory
request), the test repeats the sequence with the kill one cycle later each
time and fails unless at least one kill falls in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 24 18 36

   * - variant
     - rule
     - test
     - sequence at the ports
   * - ``lsu_order_no_beat_hold``
     - no first beat after a kill before the records of the killed
       instructions that offered a beat
     - ``replay_no_beat_hold``, ``l1_killed_gather_flush``
     - a scalar load, then a load killed while the element port stalls its
       beat. A load accepted after the kill is committed, the killed beat
       is taken and traps 12 cycles later, and the younger first beat must
       follow the trap's record. ``l1_killed_gather_flush`` replays the
       form of the trace in which the beat is taken before the kill and a
       store is accepted and committed after it
   * - ``lsu_order_early_completion``
     - a completion record waits for its translation record
     - ``replay_early_completion``
     - a committed load of two fields whose field 1 traps in translation
       and whose field 0 is then PMP-denied, with the translation record
       held for 60 cycles after the result. The completion record (Trap at
       field 0) must follow the translation record, and the handler's first
       load, accepted after the trap and committed at once, must complete
   * - ``lsu_order_early_commit_vector``
     - the core commits only when no older instruction can trap or be
       killed
     - ``replay_early_commit_vector``
     - a store to a read-only page, committed at once, and a load behind
       it. The load must stay uncommitted until the store's trap is
       reported, and is then killed or flushed
   * - ``lsu_order_early_commit_no_trap``
     - the same rule, so a scalar store performs only after every older
       vector load retires
     - ``replay_early_commit_no_trap``
     - a vector load, a scalar load, a vector load and a scalar store on
       the second vector load's line. The scalar store must not perform
       before the completion records of both loads, and the second load
       must return the line without it
   * - ``lsu_order_free_before_record``
     - a tag is freed only after its record, its last load response and
       its last accepted write
     - ``replay_free_before_record``
     - a load killed while its beat is offered and not taken, its result
       20 cycles after the beat and its record held for 80 cycles after
       the kill. A
       scalar store and load behind it are squashed, and of the store and
       three loads that follow, the one that gets the killed load's tag
       must be accepted after the record
   * - ``lsu_order_free_before_write``
     - the same rule
     - ``replay_free_before_write``
     - a committed store whose write the data cache refuses for 100 cycles
       after the translation record, with four loads behind it. The
       store's ordering output must stay high, and its completion record
       and the reuse of its tag must follow the write
   * - ``lsu_order_order_drop``
     - ``ord_clear_i`` held until retirement or kill
     - ``replay_order_drop``
     - a committed store whose ordering input stays low (an older scalar
       store waits) through its beat, result and record and for 100 cycles
       more. The store must write nothing and offer no completion record
       until the input rises, and the record must follow the write
   * - ``lsu_pipe_hold_bypass``
     - the hold ends only in the cycle after the last record
     - ``replay_hold_bypass``
     - a load killed 1 to 8 cycles after its acceptance, once in the cycle
       its beat is taken, and a load accepted in the kill cycle. The
       killed load traps one cycle after its beat and its record is held
       for 0, 3 or 6 cycles. The younger first beat must come after the
       record's cycle, and the younger load must complete
   * - ``lsu_pipe_hold_accepted_only``
     - the hold counts a beat offered but not taken in the kill cycle
     - ``replay_hold_accepted_only``
     - the same with the element port stalled up to the kill cycle, once
       with the beat first offered in the kill cycle and taken in the next
   * - ``lsu_pipe_drop_early``
     - ``ord_pending_o`` falls in the cycle after the last write
     - ``replay_drop_early``
     - a committed store of two fields in two lines, then a scalar load of
       the second line that the core offers in every cycle that the hold
       rule allows. The load must perform after the second write and read
       its data
   * - ``lsu_pipe_stage2_no_fault``
     - the second issue stage drops a request after a recorded fault
     - ``replay_stage2_no_fault``
     - a committed store of two fields in two lines whose field 0 is
       PMP-denied, with the data cache always ready. Nothing may be
       written, and the store traps at field 0 with cause 7
   * - ``lsu_pipe_free_early``
     - a tag is freed only with nothing of it in the issue stages
     - ``replay_free_early``
     - a load of two fields in two lines, a scalar load and an uncommitted
       store behind it. The load is killed 1 to 9 cycles after its result,
       once in the cycle its first memory request is accepted, and its
       record is transferred in the kill cycle. The killed load must offer
       no completion record, and the load that gets its tag must be
       accepted after its responses, which come 20 cycles after the
       requests

Configurations
~~~~~~~~~~~~~~

The testbench is built once for each configuration in the load-store unit
interface specification (section Configuration), with the fields given as
parameters of ``lsu_tb_top``. The harness reads them back from the wrapper,
prints them in the first line of every log and fails any read whose load
identifier is not below ``load_ids``. ``make lint`` and ``make elab`` check
the same configurations through the build wrapper ``cvt_lsu_build``
(``lint-lsu-medium``, ``lint-lsu-small``, ``elab-lsu-medium``,
``elab-lsu-small``), beside ``lint-lsu`` and ``elab-lsu`` for the default. A
field outside its range stops Verilator, slang and the elaboration check, and
the testbench build, which turns Verilator's elaboration ``$fatal`` into an
error.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - configuration
     - test in ``make test``
     - runs
   * - default
     - ``lsu_tb``
     - ``model_check``, every directed test and every random test on the
       seeds above
   * - medium, small
     - ``lsu_tb_medium``, ``lsu_tb_small``
     - every directed test on seed 1 except the rate tests, and every random
       test on seed 1

The rate tests (``l6_segment_unpack_rate``, ``l9_gather_index64_rate``,
``l10_unit_rate_aligned``, ``l10_unit_rate_misaligned``,
``l13_strided_rate_20``, ``l14_element_rate_lmul8`` and ``latency_idle``) are
left out of the smaller configurations, because their figures are stated for
the default. ``model_check`` does not depend on the configuration and runs
once. ``dv/lsu_tb/known_failures.txt`` applies to every configuration. With
eight load identifiers the cover point ``loads_outstanding_16`` cannot be
reached, and the small configuration's cover summary lists it as not reached,
which does not fail the run. Coverage is measured in the default
configuration only.

Cover points
~~~~~~~~~~~~

Each run prints a count for every cover point, and the run script adds them
up over all runs and lists the points that no run reached.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - cover point
     - event
   * - ``unit_load`` to ``indexed_ordered_store``
     - an instruction of the form, load or store, checked against the model
   * - ``segment_load``, ``segment_store``
     - a segment instruction checked
   * - ``fof_trim``, ``fof_trap``
     - a fault-only-first load that trims, or traps
   * - ``fault_translation``, ``fault_pmp_first_part``,
       ``fault_pmp_second_part``, ``fault_response``, ``fault_wrap``
     - a reported fault of the source, matching the model
   * - ``outcome_flush``
     - a completion record with outcome Flush
   * - ``kill_before_beat``, ``kill_after_beat``, ``kill_held_beat``
     - a kill of an instruction that offered no beat, that offered one, and
       one whose beat is held by the element port
   * - ``trap_kill``, ``commit_and_kill``
     - a kill after a trap, and a commit and a kill in one cycle
   * - ``group_split``, ``empty_last_beat``, ``straddle_result``
     - a beat returned in several groups, an empty last beat, a result
       across a page
   * - ``response_out_of_order``, ``loads_outstanding_16``,
       ``memory_backpressure``
     - a load answered before an older one, 16 loads outstanding, a request
       held by the data cache
   * - ``ordering_wait``, ``hold_rule_wait``
     - an instruction whose ordering input rose after its acceptance, a
       scalar load held by the hold rule
   * - ``reset_in_traffic``, ``first_cycle_instruction``
     - a reset with instructions in flight, an instruction offered in the
       first cycle after reset
   * - ``register_backpressure``, ``completion_backpressure``,
       ``operand_backpressure``, ``partial_row_write``
     - back-pressure at each port, a register write with some bytes
       disabled

Coverage of the block
~~~~~~~~~~~~~~~~~~~~~

``make coverage`` builds the block testbench and the unit testbenches of the
block (``dv/lsu_agu``, ``dv/lsu_load``, ``dv/lsu_queue``, ``dv/lsu_issue``,
and ``dv/lsu_store`` with its operand fetch testbench) with line and branch
coverage. It runs every directed test on seed 1, ``random``,
``random_faults``, ``random_eager`` and ``random_kill`` on seed 1,
``random_reset`` and ``random_long`` on seeds 1 and 2, and the unit
testbenches on the seeds and settings of ``make test``. A run of the block
passes only when it exits with status 0 and prints a PASS line. A failed
block test that is named in ``dv/lsu_tb/known_failures.txt`` still
contributes its counts, and any other failed run fails the check.

The cover point counts are read from the ``cover`` lines of the block
testbench's logs and added up over the runs. Every point that the testbench
prints and every point named in the table above must be reached, so the forms
between ``unit_load`` and ``indexed_ordered_store`` are taken from the
testbench's own list. A ``cover`` line that cannot be read fails the check.

Running
~~~~~~~

``dv/lsu_tb/lsu_tb.mk``, included after the flow include, adds the testbench
to ``make test`` as ``lsu_tb`` for the default configuration and as
``lsu_tb_medium`` and ``lsu_tb_small`` for the others, and its target
``lsu-tb-test`` builds and runs the default alone. ``make -C dv/lsu_tb
BUILD=<folder> VERILATOR=<simulator command>`` builds the testbench and the
model check, and with ``PARAMS="LoadIds=8 IndexRegs=1 RspLines=2 Coalesce=1"``
it builds that configuration. ``LSU_TB_BIN=<folder> dv/lsu_tb/run_tests.sh
<jobs>`` runs every test, prints one PASS or FAIL line each and exits
non-zero on a failure. ``LSU_TB_SEEDS=<n>`` runs each random test on seeds 1
to n at most, and ``LSU_TB_SKIP="<tests>"`` leaves the named tests out, which
is how the smaller configurations are run. A test named in
``dv/lsu_tb/known_failures.txt`` (one test and its reason a line) is reported
as a known issue and does not fail the run, and a listed test that passes is
reported as such. Random tests are named with their seed (``random_kill.3``),
and a random test listed without a seed stands for every seed.
Setting ``LSU_TB_TRACE`` prints every transfer of a run.

Load-store unit system testbench
--------------------------------

The system testbench runs ``cvt_lsu_top`` with Chaco-VTLB behind its
translation ports. The wrapper ``lsu_sys_top`` in ``dv/lsu_sys`` instantiates
both blocks, connects the element, result and fault ports between them, and
splits every other port struct into plain fields. A C++ harness plays the core,
the vector register file, the data cache, the walker memory and the PMP. The
data cache and the walker share one physical memory, which holds the Sv39 page
tables as well as the data, so every store accepted at the memory port is seen
by later loads and page walks. Expected register and memory contents come from
the load-store unit model in ``dv/lsu_model``. Its page map is built by walking
the tables in memory with Chaco-VTLB's model in ``dv/model`` under the current
context, and it is built again after every change to the tables. Every test
runs on a fixed seed, with assertions on and from a random initial state.

Harness
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - port
     - model
   * - instruction, commit, kill
     - a core that commits in program order. Under the target conditions each
       instruction is committed in the cycle after its acceptance. In the
       random tests an instruction is committed once no older instruction can
       trap or be killed, as the model predicts, a trap record is followed by
       a kill of the oldest younger instruction in flight, and instructions
       are killed at random
   * - ordering
     - ``ord_clear_i`` of each tag is high, or in the random tests rises one
       to four cycles after acceptance
   * - context, fence
     - a context write to Sv39 after reset. The random tests switch between
       two address spaces that share the leaf table, send SFENCE.VMA of every
       form in mid-traffic, and change page tables only when the unit is idle,
       followed by a covering fence
   * - memory request, response
     - a data cache that accepts requests in order, holds up to 32 loads,
       returns each line as it stood at acceptance after a fixed or random
       latency and in any order, writes stores at once, and answers loads of
       error lines with ``err`` and random data
   * - walker memory
     - reads and compare-and-swap on the same memory, answered in any order,
       with access errors on chosen PTE addresses
   * - PMP
     - answers the range of the previous cycle from the deny ranges
   * - operand request, data
     - answers in request order three cycles after the request, later under
       back-pressure
   * - register write, completion
     - always ready, or random back-pressure

Each instruction is checked once every older one in program order is settled,
so a load is compared with memory as it stood at its place in the program. A
killed instruction, and every instruction younger than a trap, is dropped from
the program and must leave no trace in memory. At the end the whole memory is
compared with the model, and so is the D bit of every writable page that was
mapped with D clear. The harness also fails a run on any of these:

- a failed assertion, or a payload changed or withdrawn before its transfer,
- a valid or ready output high in reset, or the instruction port not ready
  with tag 0 in the first cycle after it,
- a tag out of ring order, or given while its previous instruction is in
  flight,
- an operand request outside the instruction's groups, or a mask or store
  data row requested twice,
- a row written twice, after the completion record, for a store, or with a
  byte enabled outside the body,
- an enabled register byte that breaks the rule of the load-store unit
  model, with the same timing of response errors as in the block testbench.
  A load that the core drops from the program (killed, or younger than a
  trap) is checked against memory at its place in the program when the checks
  reach it, and a write of it that arrives later is checked as it arrives,
- a completion record or register write first offered after the kill of its
  instruction, or a second completion record,
- a store beat before the store's commit,
- a memory request with no byte enabled, over a PMP-denied range, reusing an
  outstanding load identifier, while no instruction in flight has seen its
  ordering bit high in an earlier cycle, or a store request while no committed
  store is in flight,
- a PMP range that leaves its line,
- a broken port rule of the block testbench (memory requests above a
  reported fault, and the operand requests each instruction owes),
- an ``ord_pending_o`` bit high for a load, for a tag never held, in the
  acceptance cycle or while the store's record is offered, or low in the cycle
  after a store's acceptance,
- 20,000 cycles with no acceptance, completion or kill while work is pending.

Targets
~~~~~~~

Each target has a test that measures it under the conditions of the load-store
unit interface specification: Chaco-VTLB connected, memory always ready with a
fixed latency of 6 cycles (20 where stated), operand data three cycles after
the request, every other port always ready and every instruction committed in
the cycle after its acceptance. The stream is run once to make every page
resident and then again to measure it. A throughput is the stream's amount
divided by the cycles from the first acceptance to the last completion record,
both included. The data of both passes is checked like any other test. Each
test prints ``target NAME measured FIGURE required FIGURE`` and fails when the
figure is missed. The aligned unit-stride load tests also print a ``figure``
line with the slot lifetime of the measured pass, which gives the median
cycles from an instruction's acceptance to the transfer of its completion
record, and to the next acceptance of its tag four instructions later, over
the instructions that have such a successor in the pass.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - tests
     - stream
     - required
   * - ``unit_{load,store}_{e8,e64}``
     - 32 unit-stride instructions at LMUL 8 over 16 KiB, line-aligned base
     - 56 bytes a cycle
   * - ``unit_{load,store}_{e8,e64}_mis3``
     - the same, base 3 bytes past a line
     - 50 bytes a cycle
   * - ``seg_{load,store}_nf{2,3,4,8}_{e8,e32}``
     - unit-stride segments, EMUL 4, 2, 2 and 1, the largest ``evl``, at
       least 8,192 fields
     - 7 fields a cycle
   * - ``strided_{load,store}``, ``indexed_unord_{load,store}``,
       ``indexed_ord_{load,store}``
     - 16 instructions of 128 elements at SEW 32 and LMUL 8 (32-bit indices),
       each element in its own line (stride 64, or indices that shuffle the
       lines of an 8 KiB window), 20-cycle memory
     - 0.9 elements a cycle
   * - ``indexed_unord_line_load``
     - 32 unordered indexed loads of 64 elements at SEW 64 and LMUL 8, each
       line holding eight consecutive elements in shuffled order
     - 6 elements a cycle
   * - ``load_latency``
     - one 64-byte load on an idle unit, acceptance to first register write
     - at most 26 cycles
   * - ``store_latency``
     - one 64-byte store on an idle unit, commit to first memory write
     - at most 16 cycles

Random tests
~~~~~~~~~~~~

``random`` runs 25 batches of 40 instructions over a 40-page region. Forms,
element widths, field counts, EMUL, ``evl``, ``vstart``, masks, strides and
indices are random within the limits of the specification, and some bases and
indices are misaligned or wrap past the top of the address space. Most
fault-only-first loads start a few fields before a page boundary. The region
has writable pages with D set and with D clear, read-only pages, holes,
supervisor-inaccessible user pages and leaves whose PTE read errors, two PMP
holes and two error lines, and a 2 MiB page beside it takes a tenth of the
instructions. Memory latency is 1 to 12 cycles in any order and
walks take 1 to 30 cycles. ``random_pressure`` adds back-pressure at every port
and memory latency up to 40 cycles. ``random`` runs on seeds 1 to 40 and
``random_pressure`` on seeds 41 to 60.

``reset_in_traffic`` resets both blocks and every port model together three
times in the middle of random traffic, writes the context again and goes on.
The instructions in flight at a reset are dropped. A dropped store may have
written any part of its fields, so the model then allows either value for
those bytes, and it may have set D on its pages. It runs on seeds 61 to 68.

``same_lines`` runs 400 single-register instructions of every form, loads and
stores alternating at random, on the few lines around a page boundary, with
duplicate and overlapping indices and strides from -8 to 8, while the data
cache answers in any order after 1 to 24 cycles. It runs on seeds 71 to 74.

``pte_store_fence`` covers the concurrent case of a vector store to a page
table. A window page maps the leaf table of a data page, a load caches the
data page's translation, a unit-stride store through the window rewrites its
leaf PTE to a new frame, and after the store's completion record a fence
covers the page (by address, or all entries). The loads and store that follow
must use the new frame, and the page map that the model uses is rebuilt from
the rewritten table.

``stale_fill`` runs the cases of the block testbench's test of the same name
with Chaco-VTLB connected, the page fault coming from an unmapped page, and
adds a response error on the third line of a 512-byte unit-stride load.

Spike check
~~~~~~~~~~~

Two bare-metal programs are run in Spike and replayed through the testbench.
Both use the probe code of ``dv/tests/cases/lsu_probe.c`` and ``lsu_crt.S``,
which patches each vector instruction into a slot, loads its mask, index and
source registers from memory and runs it. Every element is aligned, because
Spike traps misaligned elements, and every leaf PTE has A and D set, because
the Spike build has no Svadu.

The program in ``dv/tests/cases/lsu_vec.c`` maps a 16-page region under Sv39
with two holes, a read-only page and a user page, has the PMP deny two ranges
inside mapped pages to supervisor accesses, fills the region, and runs 100
vector loads and stores: unit-stride, segment, strided with negative and zero
strides, ordered and unordered indexed, fault-only-first, whole-register and
mask forms, masked and with ``vstart``. Of these, 33 end in a page fault, 14
in an access fault from the PMP, and three fault-only-first loads are trimmed.
Each instruction is run in M mode with MPRV set, MPP = S and SUM clear, so
that its accesses are translated as supervisor accesses.

The program in ``dv/tests/cases/lsu_priv.c`` covers superpages and the
privilege rules. Under Sv39 it maps eight 4 KiB pages, a supervisor 2 MiB page
(a leaf at level 1) directly above them, a user 2 MiB page directly above that,
and leaves the next 2 MiB unmapped. The 4 KiB pages are supervisor and user,
writable and read-only, with one hole. Each of its 118 instructions runs as a
supervisor access with SUM clear, as one with SUM set, or in U mode. A U-mode
instruction runs in U mode itself, from a code page mapped for user execution,
and returns to M mode through an ecall. The directed instructions cover:

- every form on the supervisor 2 MiB page, including a segment load that
  crosses a 4 KiB boundary inside it,
- accesses from the supervisor 2 MiB page into the user one, which page-fault
  at the 2 MiB boundary with SUM clear (a load, a store and a segment that
  straddles the boundary) and complete with SUM set,
- accesses from the user 2 MiB page into the unmapped page, which page-fault
  at the boundary in U mode and with SUM set, among them a store, a masked
  load and a mask load,
- fault-only-first loads trimmed at both 2 MiB boundaries (one on a straddling
  segment) and trapped on their first element,
- strides of 1 MiB that step through both superpages into the unmapped page,
  and indices spread over every mapped range,
- user 4 KiB pages loaded and stored in U mode and from S mode with SUM set
  and clear, a U-mode access that runs from a user 4 KiB page into the
  supervisor 2 MiB page, and a store to a read-only user page.

60 random instructions follow, each with a random privilege and SUM, within
windows of the mapped pages that the program fills (72 KiB in all). Of the 118
instructions, 51 are supervisor accesses with SUM clear, 26 with SUM set and
41 run in U mode. 57 end in a page fault and three fault-only-first loads are
trimmed.

``dv/lsu_sys/spike2case.py`` turns Spike's commit log into a case file with
the page tables, the initial memory windows, each instruction with its
privilege, SUM and operand registers, Spike's destination group, trap cause,
tval and ``vstart`` or trimmed ``vl``, and the final memory windows. The
testbench replays the file one instruction at a time. Before an instruction
whose privilege or SUM differs from that of the one before, it writes the
context port again. It compares with Spike's the completion record, the body
bytes of segments below the fault, the bytes outside the body (except the tail
of a mask load, which is agnostic) and the final memory, besides the usual
checks against the model. Spike gives no cause or tval for a trim, so only the
outcome and the new ``vl`` are compared then. The case file lists only nonzero
PTEs, so the testbench clears each page-table page before its first entry.

``make spike`` (``make -C dv/lsu_sys spike`` alone) builds both programs with
the RISC-V cross compiler, runs Spike, replays both logs and prints a line for
each program and the total below. The case files are also kept in
``dv/tests/cases`` (``lsu_vec.lcase`` and ``lsu_priv.lcase``), and the test
list replays them without Spike. ``make -C dv/lsu_sys spike-update`` rewrites
them.

.. list-table:: Spike check figures printed by ``make spike``
   :header-rows: 1
   :widths: 22 20 18 14 26

   * - program
     - vector instructions
     - traps
     - trims
     - comparison
   * - ``lsu_vec.c``
     - 100
     - 47
     - 3
     - all equal
   * - ``lsu_priv.c``
     - 118
     - 57
     - 3
     - all equal
   * - both
     - 218
     - 104
     - 6
     - all equal

The Spike check leaves out what this Spike build cannot run or the programs
do not set up: single elements that straddle two pages, A and D updates, MXR,
Sv48, NAPOT and 1 GiB pages, PTE and response errors, and the PMP in U mode.
It replays one instruction at a time, so kills, flushes and overlap between
instructions are checked against the model only.

Running
~~~~~~~

``make -C dv/lsu_sys BUILD=<folder> VERILATOR=<simulator command> JOBS=<jobs>
test`` builds the testbench and runs ``dv/lsu_sys/run_tests.sh``, which prints
one PASS or FAIL line per test and the target and figure lines, and exits
non-zero on a failure. A test listed in ``dv/lsu_sys/known_failures.txt`` with its reason
is reported as a known issue and does not fail the run.
