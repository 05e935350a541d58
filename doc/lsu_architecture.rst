Vector load-store unit microarchitecture
========================================

The vector load-store unit holds four instructions in four slots, one per
translation tag, and moves each of them through one in-order pipeline. The
address generator sends its addresses to translation, memory issue turns the
translated addresses into line requests, and the store and load paths move
the data between the data buffer and the data cache. Only the data cache
answers out of order. Loads collect their rows in the data buffer and write
each register once it is complete, and the instruction queue reports the
completion of each slot as soon as its last transfer is done. Everything runs
on one clock with one asynchronous reset domain. The behaviour at the ports
is defined in the interface specification, and this document describes how
the block produces it.

::

     instruction, commit, kill      completion, ordering
               |                            ^
               v                            |
   +---------------------------------------------------+
   |          instruction queue (4 slots)              |
   +---------------------------------------------------+
     | alloc, free, slot state to every unit   ^ faults, records, idle
     v                                         |
   +-----------+ mask, index +-----------+  beats   +-------------+
   | operand   |------------>| address   |--------->| translation |
   | fetch     |             | generator |          | unit        |
   +-----------+             +-----------+          +-------------+
     ^   | store data rows                 results,   |
     |   v                                 records    v
     | +-------------+  rows  +-------+  req   +--------------+   PMP
     | | data buffer |<------>| store |<-------| memory issue |<-->check
     | | 4 x 8 rows  |        | path  |        | I1 I2        |
     | +-------------+        +-------+        +--------------+
     |     ^ unpack  | rows       |                 | lid table
     |     |         v            v                 v
     |   +-------------+  responses  +------------+
     |   | load path   |<------------| data cache |
     |   +-------------+             +------------+
     |         |
   operand   register
   port      write

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - unit
     - module
     - job
   * - instruction queue
     - ``cvt_lsu_queue``
     - accepts instructions into the four-slot ring, holds commit and kill
       state, merges the faults of every source at the lowest field, forms
       tval, sends one completion record per instruction, frees slots in
       ring order, drives the ordering output and the first-beat hold
   * - operand fetch
     - ``cvt_lsu_operand``
     - requests masks, index registers and store data, holds the mask of
       each slot and a FIFO of index registers, writes store data rows into
       the data buffer, refetches index registers for tval, drops the data
       of killed slots
   * - address generator
     - ``cvt_lsu_agu``
     - field addresses of every form, page leaders of ``FormUnit``, beats to
       translation in program order, wrapping field faults, empty last
       beats
   * - memory issue
     - ``cvt_lsu_issue``
     - consumes translation results and records, builds line, segment and
       element requests, coalesces, checks them at the PMP port and replays
       denied ones, gates them on the ordering input, allocates load
       identifiers and response buffer credits
   * - store path
     - ``cvt_lsu_store``
     - passes requests to the memory port in order, reads store data from
       the data buffer and packs it into line writes, drops unsent loads of
       killed slots
   * - load path
     - ``cvt_lsu_load``
     - load identifier table, response buffer, unpack into the data buffer,
       register writes, response error faults
   * - data buffer
     - ``cvt_lsu_databuf``
     - eight banks, one per row, of four slots of 512 bits each

Shared types and the configuration struct are in ``cvt_lsu_pkg``.

Slots
-----

The instruction in slot s has translation tag s. Slots are allocated and
freed in ring order, so an instruction is accepted when the slot at the
allocation pointer is free. The queue registers the instruction and, in the
next cycle, pulses ``alloc_valid_o`` with its slot. From that cycle
``slot_o[s].valid`` is high and ``slot_instr_o[s]`` holds the instruction
until the slot is freed. Every unit clears its own state for the slot on the
allocation pulse. The queue clears the slot's commit, kill, stop and fault
state when it frees the slot, so a commit, kill or fault report in the free
cycle is not kept, and again when it accepts the next instruction. ``free_valid_o`` pulses in the cycle a slot is freed, and
its valid bit is low from the next cycle.

.. list-table:: Slot state broadcast by the queue (``lsu_slot_t``)
   :header-rows: 1
   :widths: 18 82

   * - field
     - meaning
   * - ``valid``
     - the slot holds an instruction
   * - ``committed``
     - the commit port has named the slot
   * - ``killed``
     - the kill port has named the slot or an older one. It stays set until
       the slot is freed
   * - ``fault``, ``fault_k``
     - the lowest faulting field known so far from any source. Registered,
       so a report is visible in the next cycle
   * - ``stop``
     - killed, or a fault found inside the block (PMP deny, response error,
       wrapping field). The address generator ends the instruction. Unlike
       ``killed``, which is set from the cycle after the kill, ``stop`` also
       rises in the kill cycle itself, so that a beat chosen in that cycle
       is dropped or emptied before it is registered

``first_hold_o`` is high while a killed slot has offered a beat and memory
issue has not yet passed on its translation record. The address generator
reads it in the cycle in which it chooses a beat, and chooses no first beat
while it is high.

Main path
---------

Every instruction takes the same path. The table follows an unmasked LMUL 8
load with a line-aligned base through it, with every page resident in the
translation unit, a memory that answers 6 cycles after it accepts a request,
and register write and completion ports that are always ready. Cycle 0 is the
acceptance cycle, and each row gives the cycle in which its step ends.

.. list-table:: Slot lifetime of an aligned LMUL 8 load
   :header-rows: 1
   :widths: 18 8 8 66

   * - step
     - cycles
     - ends in
     - action
   * - accept
     - 0
     - 0
     - instruction registered in its slot
   * - allocate
     - 1
     - 1
     - allocation pulse, which the address generator, memory issue and the
       load path see in this cycle
   * - address generation
     - 3
     - 4
     - setup and sequencer, first beat (the leader of the run) offered and
       accepted. An unmasked instruction does not wait for its mask
   * - translation
     - 6
     - 10
     - Chaco-VTLB offers the result group six cycles after the beat is
       accepted, on a vector TLB hit
   * - issue I1
     - 1
     - 11
     - the result is taken in cycle 10, and the line walker starts from the
       leader in the same cycle. The first line request is registered in
       I1, and its PMP check is offered
   * - issue I2
     - 1
     - 12
     - PMP answer, and the request is registered in I2 and offered at the
       memory port in cycle 12 when it is allowed, the ordering input is
       high and no older request waits in the store path
   * - remaining lines
     - 7
     - 19
     - one line request a cycle, the last offered in cycle 19
   * - memory
     - 6
     - 25
     - the last response is offered
   * - unpack
     - 1
     - 26
     - the response is rotated in the cycle it is taken and written into
       the data buffer in cycle 26, at the end of which the outstanding
       count of its rows falls
   * - register write
     - 2
     - 28
     - the closed row is read from the data buffer in cycle 27 and its write
       offered and accepted in cycle 28. Rows are picked oldest
       instruction first
   * - completion
     - 0
     - 28
     - record offered in the cycle its last register write is accepted, and
       taken
   * - free
     - 1
     - 29
     - the slot is freed in the cycle its record is taken, and its tag is
       accepted again from the next cycle

The lifetime, from acceptance to the first cycle in which the tag can be
accepted again, is 29 cycles, the sum of the second column. Four slots
carry 2,048 bytes, so the steady rate is at most 2,048 bytes per lifetime,
and issue adds a limit of one line a cycle, 8 cycles an instruction. The
aligned unit-stride target of 56 bytes a cycle needs a lifetime L of at most
36 cycles in the steady state. Its measured run of 32 instructions, from the
first acceptance to the last completion record, starts four instructions
together, and their bursts of eight lines follow each other at issue. The
run takes about 8L + 24 cycles, which must be at most 292, so L must be at
most 33. A change that adds a register on this path takes the cycle from
another row of this table.

The second beat, which carries the second page's leader or nothing, is
accepted in cycle 5 and its result group is taken in cycle 11. The record is
taken in cycle 12 and passed to the queue in cycle 21, two cycles after the
last request left I2. Both come well before the last register write, so
neither bounds the lifetime.

Stores follow the same path to issue, then pass through the store path,
which reads the store data rows from the data buffer (one cycle) and packs
the line (one cycle) before it offers the write. A load offered by I2 while
a request waits in the store path queues behind it, so requests leave in
program order.

Address generator
-----------------

The address generator serves slots in program order. It takes the
instruction at its slot's allocation, waits for the mask when the
instruction is masked, and for a store waits for ``slot_o[s].committed``. It
offers no first beat while ``first_hold_i`` is high. Each beat carries up to
eight fields in increasing field order, with the field index as element
index and the data width as size.

Two setup stages come ahead of the window sequencer. The first finds the
first active segment, the field at which the run crosses into a second page
and the stride multiples. The second forms the first field, the leader of
the second page and the start address. An unmasked instruction with
``vstart`` 0 starts at its base and needs no search, so an idle address
generator loads it into the sequencer in its allocation cycle and offers its
first beat three cycles after the allocation pulse. Any other instruction
offers it four cycles after the allocation pulse when it is unmasked, and
four cycles after the later of the allocation pulse and the arrival of its
mask when it is masked. An unmasked instruction never waits for anything of
the mask fetch. An indexed instruction also waits for its first index
register, and offers a beat no earlier than two cycles after that register
reaches the head of the FIFO.

For ``FormUnit`` it sends page leaders only. A run of at most 512 bytes
touches at most two 4 KiB pages, so the setup stages find both leaders
without walking the run. The first active field leads the first page. The
first stage also finds the split field, the first field with a byte in the
second page. That field leads the second page when its segment is active,
and otherwise the first field of the next active segment does, which the
second stage finds with a second search of the mask. The sequencer then
sends two beats: the first active field, and the second page's leader in the
last beat, which carries no field when the run stays in one page or the
first active field leads both pages. The first beat therefore leaves at the
same time for every element width.

Strided forms take their field addresses from the stride multiples 1 to 8,
formed once per instruction, and the start address ``base`` + ``vstart`` ×
``stride``, formed over a few cycles. Indexed forms take index registers
from the head of the index FIFO of operand fetch, pop each one when done
with it (including registers that the instruction does not need), and only
pop an entry of the slot they are working on.

A field whose bytes pass 2^64 is reported on ``agu_fault_*`` with cause 4 or
6 and its address as tval. Neither it nor any later field is sent, and the
instruction ends with an empty last beat. The address generator also ends an
instruction with an empty last beat when ``slot_o[s].stop`` rises before its
last beat, sends nothing for a killed slot that has offered no beat, and
sends one empty last beat for an instruction with no active field (a store
after its commit).

``beat_first_o`` pulses in the first cycle in which a slot's first beat is
offered, which starts the queue's count of killed slots with a beat.
``agu_idle_o[s]`` is high when no beat of slot s is offered and none will be.
A valid slot that has not been reached yet is busy, not idle.

Memory issue
------------

Results and records
~~~~~~~~~~~~~~~~~~~

Memory issue takes translation result groups and fault records in order. A
group's lanes are used in lane order, and a beat's lanes may come in several
groups. A record is passed to the queue on ``rec_valid_o`` (a one-cycle pulse
without ready) only once every request of its instruction has left issue or
will never be sent, so ``rec_valid`` tells the queue that issue is done with
the slot. The results of a killed slot are taken and dropped, and its record
is passed on. ``rows_closed_o[s]`` marks the rows of slot s for which issue
will send no further request. It is cleared at allocation, only gains bits,
and is all ones no later than the cycle of ``rec_valid_o`` for the slot.

``iss_limit_k_o[s]``, valid while ``iss_limit_valid_o[s]`` is high, is the
lowest field of slot s that issue will never send. It is the lowest of the
first squashed lane, the first denied field and the fault that the queue
reports on ``slot_o[s]``, and comes from a register. A squash or a deny
closes rows only when the record is passed, at least one cycle after it has
reached the limit, so the limit is visible no later than the rows it closes.
A flushed instruction returns every lane squashed, so the limit of a Flush
record is its first sent field. The load path cuts its register writes at
the lower of this limit and the queue's fault.

Line path
~~~~~~~~~

``FormUnit`` instructions take the line path. Only leaders were translated,
so the line walker keeps the physical page of each of the two pages that a
run can touch (from ``pa``, or ``pa2`` when the leader straddles) and forms
the physical address of every other byte from its page offset. It walks the
run one line a cycle, with the byte enables of the active fields below any
known fault, and sends one ``ReqLine`` request per line of a plain run, or
one ``ReqSeg`` request per line of a segment run. ``grp_off`` gives the
line's virtual address minus ``base``, so line byte j is byte ``grp_off`` + j
of the group in memory order, from which the store and load paths find rows
and offsets.

Three setup stages, started in the cycle after the allocation pulse, prepare
the first line, the byte bounds and the first segments of each slot. The
walker is armed with the next ``FormUnit`` instruction in ring order once its
setup is done, its mask has arrived when it is masked, and the walker has
finished the instruction before, so the byte enables of the first line are
ready before any result of the instruction arrives. Element instructions and
killed slots are passed over. An armed walker does not hold up the element
path, which serves older instructions until the walker has taken a result
group of its own instruction.

A result group of the armed instruction is decoded straight from the result
port when no other group waits in issue, and from the head of the group
queue otherwise. The page of each lane follows from its field index and the
base, and each lane that is not squashed gives the physical page of its page,
and of the next one when it straddles. A line whose page becomes known in a
cycle is built in that cycle and registered in I1, so the first line of an
idle walker is offered at the memory port two cycles after its leader's
result (cycle 12 of the Main path table).

The last line of the first page can hold the first part of a field that
straddles into the second page, which is that page's leader. The line waits
until that leader's result has been taken, or until the instruction's
results have ended. A squashed leader gives no page. Its squash sets the
slot's fault limit, which cuts the line below the squashed field two cycles
later, and the line is then sent without the field's first part.

Element path
~~~~~~~~~~~~

Strided and indexed instructions take the element path. Every active field
was translated, and the result lanes are the element queue, so no element
address is stored in the block. Issue builds one ``ReqElem`` request per
field, or per segment when the segment lies in one line, with one part per
field or field part. A field or segment that crosses a line takes two
requests, the lower line first. For unordered indexed forms, consecutive
fields in one line are coalesced into one request of up to ``Cfg.coalesce``
parts, whatever their offsets. A field that crosses into the next line is
never coalesced behind other fields, so its first part is alone in its
request. Ordered indexed forms are never coalesced.

.. list-table:: Request between issue, store path and load path (``lsu_req_t``)
   :header-rows: 1
   :widths: 18 82

   * - field
     - meaning
   * - ``slot``, ``store``
     - slot and direction
   * - ``kind``
     - ``ReqLine`` (plain unit-stride line), ``ReqSeg`` (unit-stride segment
       line), ``ReqElem`` (element path request of up to eight parts)
   * - ``line``
     - physical line address
   * - ``be``
     - bytes to read or write, limited to active fields in
       [``vstart``, ``evl``) and below the lowest known fault
   * - ``rows``
     - data buffer rows of the slot that the request touches
   * - ``grp_off``
     - ``ReqLine`` and ``ReqSeg``: line virtual address minus ``base``,
       signed
   * - ``part[]``
     - ``ReqElem``: one part per field or field part in field order, valid
       bits packed from ``part[0]``. ``ReqSeg``: ``part[0]`` describes the
       first field with a byte in the line, and the fields that follow are
       consecutive
   * - ``first_k``, ``first_part2``
     - lowest field with a byte in the request, and whether that byte is
       not the field's first
   * - ``lid``
     - load identifier

.. list-table:: Part of a request (``lsu_part_t``)
   :header-rows: 1
   :widths: 18 82

   * - field
     - meaning
   * - ``valid``
     - the part is used
   * - ``off``
     - line offset of the part's first byte
   * - ``skip``
     - bytes of the field before this part, non-zero only for the second
       part of a field split at a line
   * - ``seg``, ``field``, ``k``
     - segment i, field f and field index k

A part covers min(S - ``skip``, 64 - ``off``) bytes, where S is the field
size. In a coalesced store, a later part's bytes win over an earlier part's
on a shared byte.

PMP check and replay
~~~~~~~~~~~~~~~~~~~~

Issue has two stages. In I1 it builds the request and offers its range
(first to last enabled byte) on ``pmp_valid_o`` and ``pmp_o``. In I2 it
takes ``pmp_deny_i``. An allowed request leaves I2 once the ordering bit of
its slot was high in the cycle before (``ord_clear_i`` registered), so a
request is never offered in the cycle in which its ordering bit rises. A
load that finds the store path empty is offered at the memory port from I2
in that cycle. Every other request passes to the store path, which keeps
program order, and I1 holds behind a request that cannot leave. A load
offered at the memory port stays offered until it is taken, even when a
fault or a kill arrives meanwhile. A request offered to the store path but
not yet taken is checked again in every cycle, so it is dropped once its
slot's ``killed`` bit is high (from the cycle after the kill) and is cut by
a fault that arrives meanwhile. A killed request is dropped whatever its
ordering bit. Identifiers and credits are taken only as a request leaves I2,
so a dropped request holds none. A denied request of one part is reported on
``iss_fault_*`` with cause 5 or 7, its field, ``part2`` when the part is not
the field's first byte, and ``tval_valid`` clear, and the slot stops. A
denied request of several parts is replayed from I1 one part at a time in
field order. The parts below the first denied one are sent and the first
denied part faults. Replay costs a cycle per part and is rare, because PMP
regions are normally much larger than a line. A single-part deny is also
given to the store path on ``deny_*`` in the cycle it is found.

A request that waits in I1 behind I2 is checked again in every cycle, and
the answer for a single-part request that stayed in I1 is taken in I1. A
deny faults that part there as it would in I2 and empties I1. In the same
cycle the request waiting in I2, if it is of the same slot and not yet
offered at the memory port, is dropped when its first field is at or above
the denied field and replayed when only its later fields reach it. Issue
takes both decisions from the comparison registered in the cycle of the
check (``check_drop_o``, ``check_trim_o``), so the answer meets no new
compare.

I2 compares each request with the queue's fault of its slot, with its own
squash and deny limits, and with the load path's lowest response error of
the slot (``err_limit_*``). The load path registers that error at the end
of the cycle in which the response is taken, a cycle or more before the
queue's fault shows it, so a response error cuts the requests in I2 from the
next cycle. No request
carries a byte of a field at or above the lowest fault known in the cycle
before it is first offered at the memory port or taken by the store path,
and the store path cuts the requests it holds at the faults found later. A
response error reported in the cycle a load request leaves can therefore be
below the request. Such a request is sent, and its data is never written to a
register, because register writes cut their byte enables at the lowest
fault, as for any load that runs ahead of a fault.

Load identifiers and response credits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A load request takes the lowest free identifier and writes the request into
the load path's identifier table on ``lid_wr_*`` in the cycle it leaves I2.
The load path frees identifiers on ``lid_free_o``, after the response is
unpacked or after the store path reports a dropped load on ``lid_drop_*``.
Issue holds ``Cfg.load_ids`` identifiers.

Only segment lines wait in the response buffer, because the segment unpack
needs two consecutive lines at once. Issue holds ``Cfg.rsp_lines`` credits
after reset, takes one for each ``ReqSeg`` load, and gets credits back on
``seg_credit_ret_i`` (0 to 2 a cycle). Every other response goes straight to
the unpack, so loads in flight are limited only by the identifiers.

Store path
----------

Requests pass through the store path in order, except a load that finds it
empty, which I2 offers at the memory port directly. The store path tells
issue on ``req_direct_o`` that it would pass the offered request straight to
the memory port, and then gives the port's ready as its own. A store waits
until the rows it needs are in ``sd_rows_i``, reads them from the data
buffer (one synchronous read per bank, data in the next cycle) and packs its
bytes into the line, with a rotator for ``ReqLine``, eight fields a cycle
for ``ReqSeg``, and part placement for ``ReqElem``. Loads pass with zero
data. A load of a killed slot that has not yet been offered at the memory
port is dropped and its identifier reported on ``lid_drop_*``. A request
offered at the memory port stays offered until taken. ``st_busy_o[s]`` is
high from the cycle after a request of slot s leaves issue until the cycle
after it is taken at the memory port, and is computed from registered state
only.

A fault found after a request has left issue can still lie at or below one
that the store path holds. Requests leave issue in program order and in field
order, so two cases remain:

* A response error lies at or below the first field of every load of its
  slot that the path holds.
* A deny of the second part of field k lies above the first field of the
  request that holds the first part of field k, which is its last field.

The load path gives every response with ``err`` on ``rsp_err_*`` in the cycle
it is taken, with the slot and ``first_k`` of the request from the identifier
table, and issue gives every single-part deny on ``deny_*``. The request
stage, the pack stage and each output queue entry keep the first and last
field of their request and the line offset where the last field starts. In
the cycle a fault is found, each of them compares it with these fields and
registers the result, so the memory request valid sees no new compare. The
request taken from I2 in that cycle is compared with a response error of the
same cycle on its way in. A deny never reaches it, because issue faults or
cuts its own request at a deny in the cycle of the answer. A fault at or
below the first field sets the cut bit. A cut request is never passed on
from the pack stage to the memory port. It
moves on to the head of the output queue and is dropped there as a killed
load is, one a cycle, with its identifier on ``lid_drop_*`` when it is a
load. A deny at the last field of a request, above its first field, clears
the enables of that field from its line offset up, and the request is sent
with the bytes below the fault. A deny above the last field leaves the
request alone. Coalesced requests carry no crossing field behind other
fields, so the cleared bytes belong to that field alone. A request that is
already offered at the memory port stays offered unchanged until it is
taken.

A deny also stops a first offer in its own cycle. In the cycle a single-part
range is checked, issue gives its slot and field on ``check_*``, and tells
whether a deny of it would drop or trim the request then in I2
(``check_drop_o``, ``check_trim_o``). The request stage, the pack stage and
each queue entry compare that field with their own fields and register
whether a deny would drop or trim them. In the answer cycle only
``pmp_deny_i`` gates the first offer from the pack stage or the queue head,
so a request to be dropped is not offered and a request to be trimmed is
offered with the last field's bytes cleared. ``pmp_deny_i`` comes from a
register, so this adds one gate behind a flop to the memory request path.

A store that waits for its rows waits in the request stage, which holds one
request, so the requests behind it wait in I2, where a kill drops them in the
cycle after it. Killed loads that already passed the request stage are
dropped at the head of the output queue, one a cycle, because ``lid_drop_*``
reports one identifier a cycle. They sit only behind older requests. A live
request behind them belongs to an instruction accepted after the kill, which
reaches the store path at least 12 cycles later, so it can meet them only
when the memory port has held an older request for that long, and then
waits at most one cycle for each of them (five at most, in the request
stage, the pack stage and the three queue entries). A live request behind
cut requests waits in the same way, one cycle for each, which is no longer
than it would wait for them to be sent.

Load path
---------

Responses are taken in any order, and ``mem_rsp_ready_o`` is lowered when
the unpack is busy. The identifier gives the request, and its kind picks the
unpack.

* ``ReqLine``: a rotator places the line into at most two rows.
* ``ReqSeg``: a rotator brings eight consecutive fields from a window of two
  response lines into eight slots, and each row bank picks its fields from
  the slots, eight fields a cycle.
* ``ReqElem``: each part goes to its row and byte.

Only enabled bytes are written, through per-bank byte enables. Responses of
killed slots are dropped. A response with ``err`` set is reported on
``ld_fault_*`` with cause 5 at ``first_k`` and ``first_part2`` of the
request once it leaves the response queue. In the cycle it is taken, its
identifier is also looked up on its own, the slot and ``first_k`` go to the
store path on ``rsp_err_*``, and the lowest such field of each slot is
registered and given to issue on ``err_limit_*``.

The response port has a two-entry queue behind a registered ready. A
response that finds the queue empty goes to the unpack in the cycle it is
taken, and is stored only when the unpack takes a segment step instead. The
unpack has two stages. The first rotates the line or places the parts and
registers the result, and the second forms the per-bank writes, which the
banks register at the end of that cycle. Each load holds a count on the
rows it touches from its identifier write until the end of its write
stage, or until it is dropped, so a register write never reads a row before
its last load data is in the buffer.

A segment line that waits for the next line of its run is released when
that line arrives, when it is dropped unsent (it counts as arrived with an
error, so the spilling field gets no second part), or when its slot is
killed. A line that was never sent after a deny or a fault has no entry in
the response buffer, so the waiting line does not wait for it.

Row r of slot s is written to the register file once ``rows_closed_i[s][r]``
is set, no load of the row is outstanding, and the row holds a segment in
[``vstart``, ``evl``). When several rows are ready, the row of the oldest
instruction is picked first (from the queue's head pointer), so the oldest
slot completes and frees first. The row is picked and read from the data
buffer in one cycle, and offered from the buffer's read register in the
next, or queued when the port is not ready.

The byte enables cover active body bytes of fields below the lowest fault
known for the slot in the cycle the row is read (field index
k = i × NF + f, so a segment form is cut by segment in each field's rows).
That fault is the lowest of three limits: the queue's ``slot_o[s].fault_k``,
issue's ``iss_limit_k_o[s]`` (squashed lanes, a PMP deny, the faults issue
knows, and so every lane of a Flush record), and the load path's own
lowest response error of the slot (``err_limit_*``). The load path keeps
that error itself because the row count can fall before the queue's fault
shows it. The limit L is turned into a segment bound per field, segment
L div NF plus one for fields below L mod NF, and registered, so the enables
formed in the offer cycle use the limit that was visible in the read cycle. A byte of a field at or above the
limit keeps its old value in the register file, whatever the data buffer
row holds there, which may be data of an earlier instruction. A row with no
enabled byte is dropped. Each row is written at most once, and nothing new
is offered for a killed slot.

``ld_idle_o[s]`` is high when no load of slot s is outstanding, no closed
row of it is still to be written, and no register write of it remains after
this cycle. A write taken or dropped in the current cycle no longer counts,
so ``ld_idle_o`` depends on ``rfwr_ready_i`` and the queue can offer the
record in the cycle the last write is taken. Rows of a killed slot are not
waited for.

Operand fetch
-------------

At allocation, operand fetch requests the mask of a masked instruction
(``mask_o[s]`` is all ones for an unmasked one), then every store data row of
a store. Index registers are fetched ahead in program order on credits, up
to ``Cfg.index_regs`` registers held or in flight, for every indexed slot
that is not killed. A tval refetch from the queue has priority over index
prefetch, and its register comes back on ``tval_rsp_*`` in request order.
Data of a killed slot is dropped on arrival, and its FIFO entries are
removed. ``op_busy_o[s]`` is high while an operand request of slot s is
offered or its data is outstanding, or one of its index registers is in the
FIFO, and while slot s is valid, not killed and still has its mask, an index
register or a store data row to request. Each kind's pointer leaves a slot in
the cycle the slot is freed, so the last term holds a retired slot until
every operand it must request has been answered. A store that retires early
(on a fault, or with no active field) keeps its tag until its last data row
has arrived, and an indexed slot keeps it until the address generator has
taken every register of its index group. A killed slot requests nothing
more and is freed once its outstanding data has arrived.

Instruction queue
-----------------

Faults arrive from the address generator (``agu_fault``), memory issue
(``iss_fault``), the load path (``ld_fault``) and the translation record
(``rec``). The queue keeps the lowest by field index and part, with its
cause and tval, and sets ``stop`` for a fault found inside the block. A fault
without ``tval_valid`` has its tval formed again from the instruction:
``base`` + k × S on the line path, ``base`` + i × ``stride`` + f × S on the
strided path, and ``base`` + index[i] + f × S on the indexed path, with the
index register fetched again through ``tval_req_*``. The second part of a
field adds the part's offset within the field. The segment i = k div NF
comes from ``field_seg``, a reciprocal multiply. A fault-only-first load
traps on a fault in segment 0 and trims to segment i on a fault above it,
and a record with outcome Flush gives outcome Flush whatever else was
found.

The completion record of slot s is offered once its record has been passed
(``rec_valid``), its tval is formed, and ``ld_idle_i[s]`` is high for a load
or ``st_busy_i[s]`` low for a store. It is offered in the cycle these
conditions hold, from the oldest such slot, and is held in a register while
the core does not take it. When the last register write of a load is the
only condition left, the record is offered in the cycle that write is
accepted, so ``cpl_valid_o`` depends on ``rfwr_ready_i`` in that cycle.
No record is offered for a slot that is killed, from its kill cycle on, and
a record held on the port keeps it until it is taken, whatever becomes
ready meanwhile. Records of different slots may be offered in any
order.

``ord_pending_o[s]`` is ``valid & store & !(rec passed & !st_busy_i[s])``.

Kill and free
-------------

A kill marks the named slot and every younger valid slot that has not
retired as killed and stopped. A killed slot that has offered no beat offers
none. One
with a beat offered completes it and sends an empty last beat, and its
results and record are taken and dropped by issue. Operand fetch and the
load path drop its data and responses, and the store path drops its unsent
loads.

A retired slot is freed in the cycle its completion record is taken, or
later, once ``op_busy_i[s]`` is low. The core may not name a retired
instruction, so its tag can be given out again in the next cycle. A killed slot is freed when it has offered no beat
or its record was passed, and ``op_busy_i[s]`` is low, ``ld_idle_i[s]`` is
high, ``st_busy_i[s]`` is low, ``agu_idle_i[s]`` is high and no completion
record of it is offered. Slots are freed in ring order.

``first_hold_o`` counts killed slots that have offered a beat
(``beat_first_i``) and whose record has not been passed. Holding first beats
until it clears keeps a surviving instruction out of the translation unit's
flush window for a killed one.

Data buffer
-----------

Bank r holds row r of every slot, four words of 512 bits, behind a RAM
wrapper. It has a full-row write port for store data from operand fetch, a
per-bank write port with byte enables for the load unpack, a per-bank read
port for the store path and one read port (one slot and row) for register
writes. Reads are synchronous and return the data from before a write in the
same cycle.

Interfaces between units
------------------------

.. list-table:: Queue outputs
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``alloc_valid_o``, ``alloc_slot_o``
     - one-cycle pulse in the cycle after acceptance
   * - ``free_valid_o``, ``free_slot_o``
     - one-cycle pulse in the cycle a slot is freed
   * - ``head_o``
     - the oldest slot, for the register write order
   * - ``slot_o[s]``, ``slot_instr_o[s]``
     - slot state and instruction
   * - ``first_hold_o``
     - no first beat may be offered
   * - ``tval_req_valid_o``, ``tval_req_slot_o``, ``tval_req_vreg_o``
     - refetch of an index register for tval, with ``tval_req_ready_i``

.. list-table:: Operand fetch outputs
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``mask_o[s]``, ``mask_valid_o[s]``
     - the mask of slot s, valid from the cycle its data arrived (the cycle
       after allocation when unmasked) until the slot is freed
   * - ``idx_valid_o``, ``idx_o``
     - head of the index FIFO (slot, register within the index group,
       data), popped by ``idx_pop_i``
   * - ``sd_wr_valid_o``, ``sd_wr_slot_o``, ``sd_wr_row_o``, ``sd_wr_data_o``
     - store data row written to the data buffer
   * - ``sd_rows_o[s]``
     - rows of slot s written so far, cleared at allocation
   * - ``tval_rsp_valid_o``, ``tval_rsp_o``
     - refetched index register, in request order
   * - ``op_busy_o[s]``
     - an operand request of slot s is offered or its data is outstanding,
       or slot s, not killed, has its mask, an index register or a store
       data row left to request

.. list-table:: Address generator outputs
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``elem_valid_o``, ``elem_o``
     - the translation element port
   * - ``beat_first_o``, ``beat_first_slot_o``
     - the first beat of a slot is offered for the first time
   * - ``agu_idle_o[s]``
     - no beat of slot s is offered and none will be
   * - ``agu_fault_valid_o``, ``agu_fault_o``
     - wrapping field (``lsu_fault_t``, ``tval_valid`` set)

.. list-table:: Memory issue outputs
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``req_valid_o``, ``req_o``
     - request to the store path, with ``req_ready_i``
   * - ``lid_wr_valid_o``, ``lid_wr_o``
     - a load request written into the identifier table as it leaves issue
   * - ``rows_closed_o[s]``
     - rows of slot s that get no further request
   * - ``rec_valid_o``, ``rec_o``
     - translation record passed on once issue is done with the slot
   * - ``iss_fault_valid_o``, ``iss_fault_o``
     - PMP deny (``tval_valid`` clear)
   * - ``deny_valid_o``, ``deny_slot_o``, ``deny_k_o``
     - the same deny in the cycle it is found, one cycle ahead of
       ``iss_fault_valid_o``, for the store path
   * - ``check_valid_o``, ``check_slot_o``, ``check_k_o``
     - single-part range under PMP check in this cycle, whose answer comes
       in the next
   * - ``check_drop_o``, ``check_trim_o``
     - a deny of that part would drop or trim the request now in I2
   * - ``iss_limit_valid_o[s]``, ``iss_limit_k_o[s]``
     - lowest field of slot s that issue will never send, registered
   * - ``pmp_valid_o``, ``pmp_o``
     - PMP check, answered by ``pmp_deny_i`` in the next cycle

.. list-table:: Store path and load path outputs
   :header-rows: 1
   :widths: 28 72

   * - signal
     - meaning
   * - ``req_direct_o``
     - the offered load would go straight to the memory port, which the
       path finds empty
   * - ``st_busy_o[s]``
     - a request of slot s is held in the store path
   * - ``lid_drop_valid_o``, ``lid_drop_o``
     - an unsent load of a killed slot, or one cut by a fault, was dropped
   * - ``buf_rd_en_o``, ``buf_rd_slot_o`` (store path)
     - one read per bank for store data
   * - ``lid_free_o``
     - identifiers freed this cycle, any number
   * - ``seg_credit_ret_o``
     - response buffer credits returned this cycle, 0 to 2
   * - ``buf_wr_en_o``, ``buf_wr_slot_o``, ``buf_wr_data_o``, ``buf_wr_be_o``
     - unpack writes, per bank
   * - ``buf_rd_en_o``, ``buf_rd_slot_o``, ``buf_rd_row_o`` (load path)
     - one read for a register write
   * - ``ld_fault_valid_o``, ``ld_fault_o``
     - response error (``tval_valid`` clear)
   * - ``rsp_err_valid_o``, ``rsp_err_slot_o``, ``rsp_err_k_o``
     - a response with ``err`` is taken in this cycle, with the slot and
       ``first_k`` of its request
   * - ``err_limit_valid_o[s]``, ``err_limit_k_o[s]``
     - lowest ``first_k`` of a response error of slot s, registered from the
       cycle after the response is taken and cleared at allocation
   * - ``ld_idle_o[s]``
     - nothing of slot s outstanding or still to be written after this
       cycle

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - store
     - size
     - form
   * - data buffer
     - 4 slots × 8 rows × 64 bytes
     - eight banks of 2,048 bits with byte-enable writes, flops behind a
       wrapper
   * - masks
     - 4 × 512 bits
     - flops
   * - index FIFO
     - ``Cfg.index_regs`` × 512 bits
     - flops
   * - load identifier table
     - ``Cfg.load_ids`` entries of slot, kind, ``grp_off``, rows and up to
       eight parts
     - flops
   * - response buffer
     - ``Cfg.rsp_lines`` lines, credited, segment lines only
     - flops

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - target
     - how the design meets it
   * - unit-stride, aligned
     - one line request a cycle from issue, 256 requests for 16 KiB, and a
       slot lifetime of 29 cycles against the 33 that the measured run
       allows (Main path)
   * - unit-stride, misaligned
     - nine requests per 512 bytes, 288 for 16 KiB, at most 56.9 bytes a
       cycle in steady state and about 53 with start-up, against 50
   * - unit-stride segments
     - eight fields a cycle in the segment unpack and pack
   * - strided and indexed
     - one request a cycle, 32 identifiers against 20-cycle memory, four
       slots of LMUL 8 instructions in flight
   * - coalesced gather
     - up to eight fields a request, four index registers fetched ahead
       against the three-cycle operand latency
   * - load latency
     - acceptance to the first request offered takes 12 cycles (Main path),
       and unpack, buffer read and write 3 after the response, so the first
       write comes 21 cycles after acceptance against 26
   * - store latency
     - address generation, translation, issue and store path take about 13
       cycles after commit, against 16
