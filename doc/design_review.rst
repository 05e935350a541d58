Design review
=============

The architecture was reviewed against the requirements before design work
began, and again after its first revision. Each finding below is a concrete
case that broke the plan. The fix is now part of the architecture and of the
interface specification. The test column names the test, assertion or run
that covers the case. Test names without a unit are tests of the top-level
testbench, run as ``cvt_tb NAME`` (``cvt_tb_noad NAME`` on the build without
hardware A/D update). A test marked open has not been written yet. The
results of the runs are kept in the README, not here.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - 1
     - A gather and a scatter miss the same page with A set and D clear. The
       scatter merges into the gather's miss and sets store intent. The walk
       needs D but the head is a load, so no grant comes, the miss never
       resolves and the gather never releases. In a variant the scatter
       faults early and its later lanes are squashed, so the miss waits for
       the head forever, leaks a tracker entry and keeps its generation busy.
     - high
     - A D-clear translation that permits the store resolves load slots
       only. The entry keeps it for later loads, waits for the head for its
       stores, and is freed when no slot is pending on it.
     - ``dgrant_load_store``
   * - 2
     - The D grant ignored lower-lane faults and permissions. (a) Lane 0
       page-faults while lane 1, a store to a D-clear page, waits for a grant
       that never comes. (b) Lane 0 resolves but fails its U, SUM or W check
       at release, while lane 4's page is granted and D is set for a store
       that never happens.
     - high
     - The grant needs a store lane of the head entry pending on the miss,
       with every lower lane (and that lane's first part) resolved and
       passing the release check. The head is released once its lowest
       faulting lane and every lane below it are resolved.
     - ``dgrant_lower_lanes``
   * - 3
     - A lookup saw its page tracked at E1 and took no credit. The entry
       resolved before M, the credit went to another group, and the lookup
       met a full tracker at M. The pipeline cannot stall, so a lookup is
       lost or an entry overwritten.
     - high
     - Every lookup takes a credit at E2. A hit returns it at T2 and a merge
       in the cycle after M.
     - the miss tracker's own testbench (full tracker phase), the
       assertion in ``cvt_miss_tracker`` that allocation never finds the
       tracker full, and the formal proof of ``cvt_miss_tracker``
   * - 4
     - A fence is accepted in cycle A. In A+1 a covered walk resolves and
       fills the vector TLB, or writes the walk cache, or a walk starts from
       a walk cache entry before its removal. The removal works on the
       arrays as of the start of A+1, so the new entry survives the fence.
     - high
     - In the cycle after acceptance (the mark cycle) nothing resolves or
       starts a walk. A fill that lands in it is dropped, or met by the
       shared TLB clear that follows. Results held over it meet the stale
       mark and are discarded.
     - ``fence_sweep``, ``fence_walk_cache``
   * - 5
     - Both generations use ASID 0 with different roots. A satp write and
       then a flush-all fence restart the older gather's walk. The walk
       under the old root fills ASID 0 entries, and a gather after the
       acknowledge hits them with the old physical address.
     - high
     - When the generations share an ASID with a different root or mode,
       the non-current one matches no TLB or walk cache entry and fills
       nothing.
     - ``satp_same_asid``
   * - 6
     - A gather that faults early retires its tag, but its leftover misses
       keep its generation busy while memory withholds responses, so the
       next satp write waits.
     - medium
     - When a generation that is not current loses its last instruction,
       its misses are freed and their walks go stale.
     - ``review_gen_reuse``
   * - 7
     - Two satp writes in a row while the older generation still has an
       instruction in flight stall the context port for as long as that
       instruction takes.
     - medium
     - None. The requirements fix two generations. The stall is specified
       and the switch target is measured with the idle generation free.
     - ``address_switch``
   * - 8
     - A gather over one resident 2 MiB page, eight distinct 4 KiB frames per
       beat, takes two cycles a beat.
     - medium
     - None. Four lookup ports and a page compare before lookup are fixed by
       the requirements, so pages are told apart by 4 KiB number. The
       throughput target is measured with 4 KiB pages and this case is a
       listed limitation.
     - ``throughput``, superpage figure printed beside the target
   * - 9
     - Single-beat instructions are capped at about four elements a cycle,
       because four tags each stay busy until their fault record.
     - medium
     - None. The tag is the vector unit's instruction identifier and is
       retired only with its fault record. The target is measured with
       instructions of 64 or more elements and the cap is a listed
       limitation.
     - ``throughput``, short-instruction figure printed beside the target
   * - 10
     - E1 as first planned (second-part page, 120 pairwise compares, cut at
       four, slot numbers, credits, allocation) is about 4 ns against 3.0 ns.
     - medium
     - The front end is split into E1 (split and compares) and E2 (cut,
       slots, credits, allocation).
     - synthesis and timing of the full-size design (``make synth``). Its
       worst slack is reported in the README
   * - 11
     - An all-squashed or bare entry allocated into an empty ring is
       released in the next cycle, when the lane RAM is read in the cycle it
       is written and returns the old word.
     - medium
     - An entry is eligible for release no earlier than two cycles after
       allocation.
     - ``noncanonical_bare``, ``reset_first_cycle``, and the assertion in
       ``cvt_ram_1r1w`` that no word is read in the cycle it is written
   * - 12
     - After a D update the fill adds a second copy of the page beside the
       D-clear one, and the lowest way keeps returning the old copy, so every
       store miss walks again.
     - low
     - A shared TLB hit with D clear for a store returns its way, and the
       fill after the walk overwrites that way. A granted entry looks up the
       shared TLB again before it walks, so a D-clear copy that its own walk
       filled is found and overwritten too.
     - ``store_walk_count``, ``store_walk_count_cold``, and the shared TLB's
       and miss tracker's own testbenches

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - 1
     - Generation 0 (ASID 5) faults at element 0 while element 1's walk is
       out. The fault record is accepted, so generation 0 is idle but still
       current. A context write makes generation 1 current, and a second
       one loads ASID 9 into generation 0. Cleanup ran only when an already
       non-current generation lost its last instruction, so it never ran,
       and a new gather matches the old miss and gets ASID 5's page.
     - high
     - In every cycle in which a generation is not current and has no
       active instruction, its misses are freed, their walks and shared TLB
       lookups are killed, and its lookups reaching M are dropped. A
       generation is written only in that state.
     - ``review_gen_reuse``
   * - 2
     - A load miss on a writable page with D clear walks without store
       intent. A store to the page reaches M in the cycle the load's miss
       resolves, takes the translation directly, and is performed while the
       PTE still has D clear.
     - high
     - The resolution carries a store-OK flag (D set, a fault, or a
       translation that denies the store). A store joining in the resolve
       cycle without it stays pending, and a D-clear translation that
       permits the store leaves its entry waiting for the head.
     - ``review_store_resolving``
   * - 3
     - Generation 0 (ASID 5, root A) has a walk out. satp moves to ASID 7,
       and software fences ASID 5 to recycle it. The restarted walk from
       root A fills both TLBs under ASID 5. satp is then loaded with ASID 5
       and root B, and the next access hits the root A entry.
     - high
     - Only the current generation fills the TLBs and the walk cache. A
       non-current generation still resolves its own slots.
     - ``review_recycled_asid``
   * - 4
     - A scatter's store waits on a waiting entry. Another lane of the
       scatter faults, so the store is squashed and the entry is freed. In
       the same cycle a younger store to the page merges at M into the
       freed entry and hangs, or later takes another page's translation.
     - high
     - A waiting entry is freed only in a cycle where no slot is pending on
       it and no lookup at M matches it.
     - ``review_merge_freed``
   * - 5
     - Without hardware A/D update, a load and a store to a clean page share
       a miss. The walker turns D clear for the store into a page fault and
       the load takes it, or the store merges late and takes the D-clear
       translation.
     - high
     - In that build the walker returns a leaf with A or D clear as a
       translation, and the release check faults any access with A clear and
       any store with D clear.
     - ``review_noad_merge``, also on the build without hardware A/D
       update
   * - 6
     - An older gather traps. A younger scatter, already in the scoreboard,
       becomes the head, is granted, and sets D on a page that it never
       writes architecturally.
     - high
     - From the cycle after a trapping element's release until its fault
       record is accepted, every younger instruction is flushed, including
       one whose first beat arrives in that window. It makes no lookups from
       its later beats, gets no grant, returns its elements squashed and
       sends a record with outcome Flush.
     - ``review_store_after_trap``, ``trap_flush_window``

Third review
------------

Two changes were reviewed against the documents in the same way: a granted
miss tracker entry looks up the shared TLB again before its D-setting walk,
and the ASID is reduced to the configured width at the context and fence
ports instead of in each unit. The review found no fault in the design. It
found three faults in the documents, which were corrected.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - 1
     - As documented, only a store that matched an entry in a state other
       than resolving or waiting set store intent. A store that joins a load's
       entry in its resolve cycle, or while it waits, would leave the intent
       clear. The grant then sends the entry back to look up the shared TLB
       as a load, the lookup hits the D-clear copy, and the entry waits again
       for ever.
     - high
     - The design sets store intent for a store that matches an entry in any
       state, as both protocol models do. The architecture document now says
       so, and that a granted entry always looks up as a store.
     - ``relookup_join_resolving``, ``relookup_join_waiting``, the miss
       tracker assertion that a granted entry has store intent
   * - 2
     - The interface promised that a later store to a page makes no memory
       request after the D-setting fill. The fill is left out when the walk's
       generation stopped being current (a SUM toggle in the window) or a
       fence sweeps the shared TLB as it resolves, so one more walk follows.
     - low
     - The interface names the two cases. Nothing wrong is returned.
     - ``relookup_context_sum``
   * - 3
     - A build with an eight-bit ASID on a hart that implements sixteen ASID
       bits treats ASIDs 0x105 and 0x205 as one address space. Software that
       switches between them without a fence gets the other space's
       translations.
     - high
     - The configuration table states that ``asid_width`` must be at least
       the number of ASID bits the hart implements. The fence port ignores
       higher bits of rs2 as the privileged specification allows.
     - ``asid_width_ports`` (bits above the width at both ports)

A trap that races the D-setting walk of a younger store was also worked
through. A store holds the grant only as the head entry, so no older
instruction can trap after it. The nearest reachable case, a younger store
whose walk is in flight as an older instruction traps, sets no D
(``relookup_trap_race``).

Protocol models
---------------

The Murphi models of the messages and of the resolve pipeline found one
failure in the plan as revised. The models are run by ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - 1
     - Hardware A/D update is built. A store goes to a page with R set, W
       clear, A set and D clear. The walk cannot set D, so the translation is
       not store-OK and the entry waits for the head. The grant restarts the
       walk, which again cannot set D, and the entry cycles between waiting
       and walking while the store never resolves.
     - high
     - A translation that denies the store (W clear, or the U rule failing)
       is store-OK and resolves every slot. The store then fails its release
       check with cause 15.
     - ``make model`` (messages model, liveness run), and ``perm_faults``
       (cases with D clear on a read-only page and on a U page with SUM
       clear)

Each rule that the models depend on can be switched off in them, and the
failure that it prevents then comes back as a counterexample.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - rule removed
     - counterexample
     - test or run
   * - a translation that denies the store answers it
     - a store to a page with W and D clear walks forever
     - ``make model`` (messages model, liveness run, and resolve pipeline
       model), ``perm_faults``
   * - nothing resolves in the mark cycle
     - a walk that a fence covers fills a TLB
     - ``make model`` (resolve pipeline model), ``fence_sweep``
   * - a miss in the resolve cycle takes the broadcast translation
     - a slot stays pending on a freed entry
     - ``make model`` (resolve pipeline model). Top-level test open
   * - a waiting entry is kept while a miss at M matches it
     - a slot stays pending on a freed entry
     - ``make model`` (resolve pipeline model), ``review_merge_freed``

Vector load-store unit
----------------------

The architecture of the vector load-store unit was reviewed against the
requirements and the Chaco-VTLB interface specification before design work
began. Each fix below is part of the load-store unit's architecture and
interface specification. The tests are tests of the load-store unit's
testbenches, and a failing one is listed in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - L1
     - A wrong-path gather is killed after its first beat. A correct-path
       store is accepted, committed and sent at once. The gather's walk
       later traps, translation flushes every younger instruction whose
       first beat came before the gather's record, and the committed store
       comes back flushed. It is never performed, and the core never kills
       a committed instruction. In a variant a load traps on a PMP deny, its
       trap is reported before its translation record, the handler's first
       vector store is sent, and a later translation trap of the same load
       flushes it.
     - high
     - After a kill, no first beat is offered until the records of every
       killed instruction that offered a beat have arrived. A completion
       record waits for the instruction's own translation record. A fault
       found in the block ends the instruction with an empty last beat.
     - ``l1_killed_gather_flush``, ``l1_pmp_trap_before_record`` (block
       testbench), and ``make model``
   * - L2
     - A store waiting for its commit and three loads behind it are killed
       before any beat. No translation record will come, so with a free
       rule of "after the record" the four tags never free and the
       instruction port stays low. A beat offered but not taken at the kill
       (element ready low during a fence) cannot be withdrawn either.
     - high
     - A killed instruction that offered no beat sends nothing and frees
       without a record. One that offered a beat completes it and ends with
       an empty last beat. An instruction with no active field sends one
       empty last beat.
     - ``l2_kill_unsent``, ``l2_kill_held_beat``,
       ``l2_kill_between_beats``, ``l2_no_active_field``
   * - L3
     - A killed or retired tag is reused while its operand data, a load
       response, a register write or a completion record is still in flight
       or offered. The stale transfer lands in the new instruction's rows,
       mask or record.
     - high
     - A tag frees only when no load response or operand data of it is
       outstanding and no transfer of it is offered.
     - ``l3_tag_reuse_in_flight``, ``rows_before_record``
   * - L4
     - A gather gets a response error at element 10 with elements 11 to 30
       outstanding. The trap is reported once 0 to 9 arrive, and the late
       responses then write v9 to v11 in the trap handler's time. The same
       happens after a PMP deny and after a trim.
     - high
     - Once a fault is known, the instruction sends no further request. The
       completion record waits until no load of it is outstanding and every
       register write is accepted.
     - ``l4_late_responses``, with register writes checked against the
       record's cycle in every run
   * - L5
     - A coalesced gather with indices 12, 0, 4, 8, 28, 16, 20, 24 in one
       line is unpacked from one line offset, so seven elements are wrong.
       The masked variant overwrites masked-off elements.
     - high
     - The load identifier keeps a line offset and field index for each
       coalesced part.
     - ``l5_coalesced_gather`` (permuted, repeated and masked indices)
   * - L6
     - A segment unpack through one byte crossbar places one field per
       segment a cycle, 2 fields a cycle at NF 8 and EEW 32 against 7. The
       store pack has the same bound.
     - high
     - A rotator brings eight consecutive fields from a two-line window into
       eight slots, and each row bank picks its fields from the slots.
       Stores use the mirror.
     - ``l6_segment_unpack_rate``, and the segment targets of the system
       testbench (``seg_load_*``, ``seg_store_*``), which pass
   * - L7
     - A vector store's last write is accepted and the ordering output
       drops, but the data cache only promised order on one port, so a
       younger scalar load on its own port, or a page walk, can read the old
       value. The ordering output also does not exist before the store is
       accepted.
     - high
     - The data cache contract: an accepted store is seen by every later
       access on any port, page walks included. The core holds younger
       scalar accesses from the store's dispatch.
     - ``make model`` (ordering protocol model), and
       ``l7_store_then_scalar_load`` with the port contract in the memory
       model
   * - L8
     - In a scatter, element 3 wraps past the top of the address space.
       Element 4, on a D-clear page, is granted by translation and D is set,
       but the store stops at element 3. The same happens for released
       fields of a faulting segment that the store would skip.
     - high
     - The address generator ends the instruction at a wrapping field. A
       store performs every field that translation released below the
       fault. A PMP deny above which translation set D is a stated
       exception, because no exact fix exists with translation unchanged.
     - ``l8_wrap_dclear_above``, ``l8_segment_store_fault``, with the D
       pages compared against the model
   * - L9
     - Two index registers against a three-cycle operand latency feed at
       most 4 to 5.3 elements a cycle for 64-bit indices, against 6.
     - medium
     - Four index registers are fetched ahead on credits.
     - ``l9_gather_index64_rate`` and the system testbench's
       ``indexed_unord_line_load``. Both fail (known issue): 5.6 and 5.83
       elements a cycle against 6
   * - L10
     - A misaligned unit-stride run needs nine requests per 512 bytes, 288
       for 16 KiB against a budget of 292 cycles, so at most 56.9 bytes a
       cycle in steady state and about 53 with start-up.
     - medium
     - None. Lines are not merged across instructions. The misaligned
       figure was set to 50 bytes a cycle before any design, and the aligned
       figure stays 56.
     - ``l10_unit_rate_aligned``, ``l10_unit_rate_misaligned`` and the
       system testbench's ``unit_*`` targets. Stores meet both figures,
       loads miss them (known issue)
   * - L11
     - A PMP deny or response error on the element path needs the element's
       virtual address for tval, and nothing keeps it. On the second part of
       an element split at a page, the part's address is the convention.
     - medium
     - tval is formed again from the instruction, with the index register
       fetched again on the indexed path, and is the address of the failing
       part.
     - ``l11_tval_refetch``, ``fault_pmp``, ``fault_response``
   * - L12
     - A reset of the unit alone leaves load responses and operand data in
       flight, and they are taken as the new instructions' data.
     - medium
     - The translation unit, the data cache port and the register file ports
       are reset with the unit.
     - ``l12_reset_mid_traffic``, ``random_reset``, and the system
       testbench's ``reset_in_traffic``, each with the neighbours reset
       together and an instruction in the first cycle after
   * - L13
     - Crediting every load through the response buffer limits loads in
       flight to a few lines.
     - low
     - Only segment lines are credited, and other responses go straight to
       the unpack.
     - ``l13_strided_rate_20``, and the system testbench's strided and
       indexed targets, which pass
   * - L14
     - With four tags, eight-element instructions cannot reach 0.9 elements
       a cycle at 20-cycle memory.
     - low
     - None. The element targets are measured at LMUL 8, like Chaco-VTLB's
       resident target.
     - ``l14_element_rate_lmul8``, and the system testbench's strided and
       indexed targets, which pass

Faults of the load-store unit plan met in design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These faults of the plan were found while the specification and the RTL were
written, after the review above. Each is fixed in the interface
specification or the architecture, and covered as shown.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - D1
     - The plan forms the tval of a strided field as base plus field index
       times stride, which is wrong for a segment field with NF above 1.
     - medium
     - tval is base + i × stride + f × S for field f of segment i, plus the
       part's offset for a second part.
     - ``l11_tval_refetch``, ``fault_pmp``
   * - D2
     - The plan lets the ordering output drop in the cycle after a store's
       last write is accepted, but the last write is known only when the
       store's translation record has arrived.
     - medium
     - ``ord_pending_o`` falls once the record is transferred and every
       write is accepted, in the cycle after the last write at the
       earliest, and before the completion record is offered.
     - ``l7_store_then_scalar_load``, ``make model``
   * - D3
     - A store that faults early retires while store data rows it no longer
       needs are still on their way from the operand port. Freed at once,
       its tag's next instruction takes the stale rows.
     - high
     - A retired tag is freed only when no operand request of it is
       offered or outstanding.
     - ``l3_tag_reuse_in_flight``, queue proof (``make formal``)
   * - D4
     - A commit or kill of an instruction that has retired names a tag that
       may already belong to a new instruction.
     - high
     - The core must not commit or kill a retired instruction. A retired
       load's register writes are discarded by the core.
     - top-level assumptions of ``cvt_lsu_top``, ``random_kill``
   * - D5
     - The second part of a field split at a line is denied by PMP after its
       first part, in the line below, has been written.
     - low
     - None: the two parts are separate accesses, as for a misaligned store
       performed in two parts. The specification states that the first part
       may have been written.
     - ``fault_pmp`` (first and second parts)
   * - D6
     - The address generator registers its beats and saw a kill only in the
       cycle after it, so a killed instruction could offer a new beat after
       the kill.
     - high
     - The slot's stop state rises in the kill cycle itself.
     - ``l2_kill_between_beats``, ``random_kill``
   * - D7
     - The plan's main path gives memory issue two cycles, but a registered
       PMP check answered in the next cycle and a registered request need
       more. With them the load latency and unit-stride load throughput
       targets were missed.
     - medium
     - Memory issue offers its request from the second stage, and the queue
       offers a completion record in the cycle it becomes ready and frees a
       retired head in the cycle the record is taken. The latency targets
       are now met. Aligned unit-stride loads still miss their figure (see
       the README's known issues).
     - system testbench targets (``make test``)

Review of the slot lifetime changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The changes that shorten a slot's lifetime (a load offered at the memory
port from the second issue stage, the line walker started by a leader's
result, oldest-first register writes, the completion record offered in the
cycle of the last register write, the slot freed in the cycle its record is
taken) and the byte enables cut at the fault were reviewed against the
requirements and the updated interface specification and architecture
before their RTL was written, in the same way as the plan. The reviewer had
not seen the RTL. Findings marked as already met were found in the RTL
afterwards to hold, and each has a test that shows it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - R1
     - A commit or kill that names a slot in the cycle its record is taken
       sets the committed or killed bit after the slot is freed, so the
       slot's next instruction could start with it.
     - high
     - Commit and kill act only on slots that are not freed in that cycle,
       and a slot's state is cleared when it is freed. A kill that names the
       freed slot still kills every younger one. Units already read the
       valid bit first, so no carry-over was seen before the fix.
     - ``take_cycle`` (queue testbench), queue proof ``slot_clean_a``
   * - R2
     - A load offered from I2 in the cycle its ordering input rises reaches
       the data cache together with the older scalar store it must follow.
     - high
     - I2 uses the ordering input as registered in the cycle before.
     - ``ordering gate, kills and faults of other sources`` (issue
       testbench, which fails a request offered before a cycle with the
       ordering input high)
   * - R3
     - With loads offered from I2, a killed load could still be offered
       after its kill, and a killed load that waits in I2 for an ordering
       input that never rises holds its slot and the first-beat hold for
       ever.
     - high
     - I2 drops a request of a killed slot whatever its ordering input, and
       nothing new of a killed slot leaves I2. Identifiers and credits are
       taken only as a request leaves I2, so none has to be returned.
     - ``kill while waiting for the ordering input`` (issue testbench)
   * - R4
     - Issue closes the rows above a squashed lane when it takes the lane,
       but the queue learns the fault only from the translation record, so
       a row above the squash could be written with stale bytes, and a
       Flush names no field.
     - high
     - Issue exports its per-slot limit (squash, PMP deny, known faults),
       visible no later than the rows it closes. The register write cut uses
       the lowest of that limit, the queue's fault and the load path's own
       lowest response error. A Flush record comes with every lane squashed,
       so the limit covers it.
     - ``l15_fault_keeps_old_bytes``, ``stale_fill``, ``test_stale`` (load
       testbench), issue testbench limit check
   * - R5
     - A line walker that starts early could build the line holding the
       first part of the next page's leader before that leader's result,
       so a store would write the first part of a field whose page faults.
     - high
     - The last line of a page waits for the next page's leader, and a
       squashed leader cuts it through issue's limit.
     - ``late straddling leader``, ``straddling leaders`` (issue testbench)
   * - R6
     - A record that becomes ready through the last register write could be
       offered for a killed slot after its kill.
     - medium
     - None needed: a kill stops the record from the kill cycle on, the new
       term included, and a record already offered keeps the port.
     - ``kill_last_write`` (queue testbench)
   * - R7
     - The architecture said the address generator walks a unit-stride run
       eight fields at a time, which would take 64 windows at EEW 8.
     - medium
     - Wording: the setup stages find both leaders of the run. EEW 8 and 64
       reach the same rate.
     - ``unit_load_e8``, ``unit_load_e64`` (system testbench)
   * - R8
     - The two documents stated the time of the byte enable cut differently.
     - medium
     - The interface states the rule at the ports, with the exception for a
       row whose responses all came before the error response. The
       architecture cuts at the fault visible in the cycle the row is read.
     - register byte check of the block and system testbenches
   * - R9
     - A segment line waiting in the response buffer for a partner line that
       is killed, dropped or never sent would hold its identifier and credit.
     - medium
     - None needed: a kill skips the waiting line, a dropped partner counts
       as arrived with an error, and a line never sent has no entry.
     - ``test_segment_partner`` (load testbench), credit check at the end of
       every load testbench run
   * - R10
     - ``op_busy_o`` did not cover operand requests still to be made, so a
       retired slot could be freed before them.
     - medium
     - Operand fetch leaves a slot in the cycle it is freed, and
       ``op_busy_o`` also covers the mask, index registers and store data
       rows left to request for a slot that is not killed. The index term
       was found missing in the small configuration, where it caused a hang,
       and the mask and store data terms when a store with no active field
       was freed with source rows never requested.
     - ``early retire`` (operand testbench), ``random_long`` in the small
       configuration, ``store_rows_after_record``, ``store_rows_nf4_to_8``,
       ``store_rows_evl0``, ``store_rows_vstart_at_evl``
   * - R11
     - The tag free rule read as broken when the record and the last write
       are transferred in the cycle of the free.
     - low
     - Wording: the tag is free for a new instruction from the next cycle.
     - none (wording)
   * - R12
     - The budget text gave the start-up cost of the measured run wrongly,
       and the load latency row still routed loads through the store path.
     - low
     - Wording: the run takes about 8L + 24 cycles, so L must be at most 33.
     - ``unit_load_e64`` lifetime figure (system testbench)
   * - R13
     - Three sentences of the interface disagreed with the rule that a
       load request above a same-cycle response error may be sent.
     - low
     - Wording aligned: only a response error can be reported in the cycle
       a request above it is offered.
     - ``stale_late_request``
   * - R14
     - ``ld_idle`` of a killed slot read as waiting for rows it never
       writes, and ``pmp_deny_i`` was only advised to come from a register.
     - low
     - Wording: rows of a killed slot are not waited for, and
       ``pmp_deny_i`` must come from a register.
     - none (wording)

Review of the fault cut changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The changes that cut requests at faults found after they left issue (the
load path's response error given to I2 after one register, the store path's
cut and trim of held requests at response errors and PMP denies, no crossing
field coalesced behind other fields) and the operand rule that keeps a
retired slot busy while an operand is left to request were reviewed against
the requirements and the updated architecture in the same way, after their
RTL was written. The reviewer did not read the RTL. C1, C2 and C4 were
checked in the RTL afterwards and found to be wording faults of the
architecture only.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - C1
     - The architecture said that a deny above the first field of a held
       request trims its last field. Three one-field stores held behind a
       deny of field 3 would then all lose their bytes.
     - high
     - Wording: only a deny at the last field of a request, above its
       first field, trims it, and a deny above the last field leaves it
       alone, as the store path does. An assertion checks that a deny above
       the first field reaches the last field alone.
     - ``fault_pmp`` and ``random_faults`` on seeds 1 to 40, the deny
       cases of the store path testbench
   * - C2
     - A load taken from I2 in the cycle of a response error of its slot
       seemed to escape both the I2 cut and the store path's compare.
     - high
     - Wording: the request taken from I2 is compared with a response error
       of the same cycle on its way in.
     - ``resp_error_cut_backpressure``, the response error cases of the
       store path testbench
   * - C3
     - A first part of field k held in the store path could be first
       offered in the cycle in which the deny of its second part arrives,
       which the memory port rule forbids.
     - medium
     - The check of a single-part range is given to the store path a cycle
       ahead, so in the answer cycle only ``pmp_deny_i`` gates the first
       offer. The architecture no longer names a translation record among
       the faults that may be reported in the cycle a request leaves.
     - ``random_reset`` seed 16, the same-cycle deny case of the store path
       testbench
   * - C4
     - It was unclear whether the pack stage drops a cut load, which could
       lose its identifier or put two drops in one cycle.
     - low
     - Wording: cut requests move on to the queue head and are dropped only
       there, one a cycle, and the pack stage never offers one.
     - credit and identifier checks of the store path testbench
   * - C5
     - The interface did not say that a retired store or masked instruction
       can still request operands after its completion record is taken.
     - low
     - Wording in Operands: such requests come until the tag is given
       again, are answered as any other, and their data is not used.
     - ``store_rows_after_record``, ``store_rows_evl0``

Review of the RTL of the fault cut changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL of the same changes was then reviewed against the interface and the
architecture, with cases worked cycle by cycle and confirmed by directed
block tests.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix, or reason for none
     - test or run
   * - D1
     - A strided load whose field straddles a line has the second part of
       field k denied while the first part waits in I2 for its ordering
       input or a load identifier. Issue took a PMP answer only for a
       request that had just reached I2, so the part in I1 was checked
       again every cycle and its denies ignored, and the first part was
       offered after the deny was answered.
     - high
     - A deny of a single part that stays in I1 faults it there in the
       cycle of the answer, and the request waiting in I2 is dropped, or
       replayed part by part below the field, in the same cycle.
     - ``deny_held_load``, ``deny_lid_stall``, the first-stage deny cases
       of the issue testbench, ``random_reset`` seed 147 (run once, outside
       ``make test``)
   * - D2
     - The interface let only a store or masked instruction request
       operands after its completion record, while an indexed instruction
       can also request index registers then.
     - low
     - Wording in Operands, which names all three.
     - ``index_after_record``, ``index_after_record_wrap``
   * - D3
     - The interface did not say when each kind of fault counts as
       reported for the memory port rule.
     - low
     - Wording in Memory port, as the port rule checker counts them.
     - port rule checker of the block and system testbenches
