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
  for branches separately. Points are merged by source position, so a point
  counts as hit when any instance, build or test reaches it.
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
