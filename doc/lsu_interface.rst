Vector load-store unit interface specification
==============================================

The vector load-store unit executes the RISC-V vector loads and stores of an
RV64GCV core with a VLEN of 512 bits. It accepts decoded instructions in
program order and keeps up to four of them in flight. It sends their element
addresses to a translation unit with the port protocol of Chaco-VTLB, reads
and writes 64-byte lines of a data cache, writes loaded registers to the
vector register file and reports one completion record per instruction.
Instructions complete out of order. Memory responses may arrive in any order,
and program order against the scalar core's loads and stores is kept through
an ordering port and a hold rule that the core follows. Loads and stores
follow the RISC-V vector specification, chapter Vector Loads and Stores,
except where this document states otherwise.

The block is ``cvt_lsu_top``. Its types and the configuration struct are in
the package ``cvt_lsu_pkg``, which imports ``cvt_pkg`` for the translation
port structs. Every struct and field named here is declared in one of the two
packages. The translation ports are those of Chaco-VTLB, specified in the
Chaco-VTLB interface specification, and any translator that keeps that
protocol can be connected to them.

Configuration
-------------

``cvt_lsu_top`` takes one configuration parameter ``Cfg`` of type
``cvt_lsu_cfg_t`` and one type parameter per port struct. The type parameters
default to the package types (``lsu_instr_t``, ``lsu_cpl_t``,
``lsu_opreq_t``, ``lsu_opdata_t``, ``lsu_rfwr_t``, ``lsu_mem_req_t``,
``lsu_mem_rsp_t``, ``lsu_pmp_req_t``, and ``elem_req_t``, ``result_t`` and
``fault_t`` of ``cvt_pkg``), and a replacement must have the same fields.

.. list-table:: ``cvt_lsu_cfg_t`` fields (default ``LsuDefaultCfg``)
   :header-rows: 1
   :widths: 16 10 12 62

   * - field
     - default
     - range
     - meaning
   * - ``load_ids``
     - 32
     - 1 to 32
     - load identifiers, and so the most loads outstanding at the memory
       port
   * - ``index_regs``
     - 4
     - 1 or more
     - index registers fetched ahead of address generation
   * - ``rsp_lines``
     - 8
     - 2 to 31
     - response buffer lines for unit-stride segment loads
   * - ``coalesce``
     - 8
     - 1 to 8
     - most fields of an unordered indexed instruction that one memory
       request carries

A field outside its range stops elaboration with a ``$fatal`` message from
``cvt_lsu_top``. The fields size the block's tables and nothing else. Port
widths, the number of slots and the sizes below are fixed, so a smaller
configuration uses the low part of each field and leaves the rest unused.

.. list-table:: Fixed sizes
   :header-rows: 1
   :widths: 26 14 60

   * - package constant
     - value
     - what it fixes
   * - ``MaxLids``, ``LidW``
     - 32, 5 bits
     - the upper bound of ``load_ids`` and the width of ``lid`` at the
       memory port. A configuration with fewer identifiers uses only those
       below ``load_ids``
   * - ``MaxParts``
     - 8
     - the upper bound of ``coalesce``, and the part descriptors that every
       internal memory request carries
   * - ``MaxRspLines``
     - 31
     - the upper bound of ``rsp_lines``, set by the five-bit credit counter
       of memory issue
   * - ``LsuSlots``
     - 4
     - slots and tags, from ``NumTags`` of ``cvt_pkg``
   * - ``VlenBits``, ``LineBytes``
     - 512, 64
     - the register and line widths of every data port

The project builds and tests three configurations (Chaco-VTLB test plan,
section Vector load-store unit). The build wrapper ``cvt_lsu_build`` sets the
fields from the integer parameters ``LoadIds``, ``IndexRegs``, ``RspLines``
and ``Coalesce``, and ``LSU_CONFIGS`` in the Makefile names the
configurations beside the default.

.. list-table:: Configurations
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - name
     - ``load_ids``
     - ``index_regs``
     - ``rsp_lines``
     - ``coalesce``
   * - default
     - 32
     - 4
     - 8
     - 8
   * - medium
     - 16
     - 2
     - 4
     - 4
   * - small
     - 8
     - 1
     - 2
     - 1

The performance targets hold for the default configuration only.

Clock and ports
---------------

The block has one clock ``clk_i`` (333 MHz target) and one active-low reset
``rst_ni``, asserted asynchronously and released synchronously to ``clk_i``.
Every port except commit, kill, PMP check and ordering is a valid/ready
handshake. A transfer takes place in a cycle where valid and ready are both
high at the rising edge. Once valid is asserted, the sender must hold valid
and the payload stable until the transfer, and the block does the same on its
outputs. Every ready output depends on the block's state only, never
combinationally on a valid input of the same port.

.. list-table:: ``cvt_lsu_top`` ports
   :header-rows: 1
   :widths: 26 8 16 50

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
   * - ``instr_valid_i``, ``instr_ready_o``
     - in, out
     - ``logic``
     - instruction handshake
   * - ``instr_i``
     - in
     - ``lsu_instr_t``
     - one decoded instruction
   * - ``instr_tag_o``
     - out
     - ``tag_t``
     - tag that the instruction offered now will get, valid while
       ``instr_ready_o`` is high
   * - ``commit_valid_i``, ``commit_tag_i``
     - in
     - ``logic``, ``tag_t``
     - one-cycle commit of an instruction, in program order
   * - ``kill_valid_i``, ``kill_tag_i``
     - in
     - ``logic``, ``tag_t``
     - one-cycle kill of an instruction and every younger one
   * - ``cpl_valid_o``, ``cpl_ready_i``
     - out, in
     - ``logic``
     - completion handshake
   * - ``cpl_o``
     - out
     - ``lsu_cpl_t``
     - completion record
   * - ``opreq_valid_o``, ``opreq_ready_i``
     - out, in
     - ``logic``
     - operand request handshake
   * - ``opreq_o``
     - out
     - ``lsu_opreq_t``
     - register to read
   * - ``opdata_valid_i``, ``opdata_ready_o``
     - in, out
     - ``logic``
     - operand data handshake
   * - ``opdata_i``
     - in
     - ``lsu_opdata_t``
     - one 512-bit register, in request order
   * - ``rfwr_valid_o``, ``rfwr_ready_i``
     - out, in
     - ``logic``
     - register write handshake
   * - ``rfwr_o``
     - out
     - ``lsu_rfwr_t``
     - one register of a load's destination group
   * - ``elem_valid_o``, ``elem_ready_i``
     - out, in
     - ``logic``
     - translation element handshake
   * - ``elem_o``
     - out
     - ``elem_req_t``
     - one beat of element addresses
   * - ``result_valid_i``, ``result_ready_o``
     - in, out
     - ``logic``
     - translation result handshake
   * - ``result_i``
     - in
     - ``result_t``
     - one group of element results
   * - ``fault_valid_i``, ``fault_ready_o``
     - in, out
     - ``logic``
     - translation fault record handshake
   * - ``fault_i``
     - in
     - ``fault_t``
     - one translation record per instruction
   * - ``mem_req_valid_o``, ``mem_req_ready_i``
     - out, in
     - ``logic``
     - data cache request handshake
   * - ``mem_req_o``
     - out
     - ``lsu_mem_req_t``
     - line read or write
   * - ``mem_rsp_valid_i``, ``mem_rsp_ready_o``
     - in, out
     - ``logic``
     - data cache response handshake
   * - ``mem_rsp_i``
     - in
     - ``lsu_mem_rsp_t``
     - line data of a load
   * - ``pmp_valid_o``, ``pmp_o``
     - out
     - ``logic``, ``lsu_pmp_req_t``
     - physical range to check, no handshake
   * - ``pmp_deny_i``
     - in
     - ``logic``
     - answer to the check of the previous cycle
   * - ``ord_clear_i``
     - in
     - ``tag_mask_t``
     - per tag, every older scalar store has performed
   * - ``ord_pending_o``
     - out
     - ``tag_mask_t``
     - per tag, the instruction is a store that may still write memory

Instructions
------------

Instruction port
~~~~~~~~~~~~~~~~

The dispatcher decodes the instruction and computes the effective vector
length, the field count and the register counts. Widths are given as log2 of
bytes and register counts as log2 of registers.

.. list-table:: ``lsu_instr_t``
   :header-rows: 1
   :widths: 14 20 66

   * - field
     - type
     - meaning
   * - ``form``
     - ``lsu_form_e``
     - ``FormUnit`` (0), ``FormStrided`` (1), ``FormIdxUnord`` (2),
       ``FormIdxOrd`` (3)
   * - ``store``
     - ``logic``
     - 1 for a store, 0 for a load
   * - ``fof``
     - ``logic``
     - fault-only-first load
   * - ``nf``
     - 3 bits
     - fields per segment minus one (NF - 1, 0 to 7)
   * - ``eew``
     - 2 bits
     - data element width, log2 of bytes (0 to 3)
   * - ``idx_eew``
     - 2 bits
     - index element width, log2 of bytes (indexed forms)
   * - ``emul``
     - 2 bits
     - registers per field, log2 (0 to 3). A fractional EMUL is sent as 0
   * - ``idx_emul``
     - 2 bits
     - registers of the index group, log2 (indexed forms)
   * - ``masked``
     - ``logic``
     - the instruction is masked by v0
   * - ``evl``
     - ``evl_t`` (10 bits)
     - effective vector length in segments, 0 to 512
   * - ``vstart``
     - ``elem_idx_t`` (9 bits)
     - first segment to process
   * - ``base``
     - ``va_t``
     - base address (rs1)
   * - ``stride``
     - ``va_t``
     - byte stride (rs2), two's complement (strided forms)

Fields that a form does not use are ignored. In the rest of this document
NF is ``nf`` + 1, S is the field size in bytes (``1 << eew``), SI is the
index size in bytes (``1 << idx_eew``), EMUL is ``1 << emul`` registers and
IEMUL is ``1 << idx_emul`` registers.

Forms
~~~~~

.. list-table:: Encoding of the supported instructions
   :header-rows: 1
   :widths: 30 14 56

   * - instructions
     - ``form``
     - other fields
   * - ``vle``, ``vse``
     - ``FormUnit``
     - ``nf`` 0, ``eew`` from the width, ``emul`` from EMUL, ``evl`` = vl
   * - ``vleff``
     - ``FormUnit``
     - as ``vle`` with ``fof`` 1
   * - ``vlseg``, ``vsseg``, ``vlseg...ff``
     - ``FormUnit``
     - ``nf`` = NF - 1, ``fof`` 1 for the fault-only-first form
   * - ``vlse``, ``vsse``, ``vlsseg``, ``vssseg``
     - ``FormStrided``
     - ``stride`` = rs2
   * - ``vluxei``, ``vsuxei``, ``vluxseg``, ``vsuxseg``
     - ``FormIdxUnord``
     - ``eew`` and ``emul`` from SEW and LMUL, ``idx_eew`` and ``idx_emul``
       from the index width
   * - ``vloxei``, ``vsoxei``, ``vloxseg``, ``vsoxseg``
     - ``FormIdxOrd``
     - as the unordered form
   * - ``vl<nr>re<w>``, ``vs<nr>r``
     - ``FormUnit``
     - ``nf`` 0, ``emul`` = log2 of the register count, ``masked`` 0,
       ``evl`` = registers × 64 / S (the store has ``eew`` 0)
   * - ``vlm``, ``vsm``
     - ``FormUnit``
     - ``nf`` 0, ``eew`` 0, ``emul`` 0, ``masked`` 0,
       ``evl`` = ceil(vl / 8)

An instruction must also meet these limits, or the behaviour is undefined
and an assertion flags it: NF × EMUL is at most 8, ``evl`` × NF is at most
512, ``evl`` is at most EMUL × 64 / S and, for indexed forms, at most
IEMUL × 64 / SI, ``fof`` is set only on a ``FormUnit`` load, and
``vstart`` is below 512.

Segments, fields and addresses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Segment i holds NF fields. Field f of segment i has the field index
k = i × NF + f, which is below 512 for every legal instruction. The field
index is the element index seen by the translation unit. The segment of a
field index is k div NF, which the package function ``field_seg`` gives.

Segment i is active when ``vstart`` ≤ i < ``evl`` and either ``masked`` is
clear or mask bit i is set. Mask bit i is bit i mod 8 of byte i div 8 of
v0. Every field of an active segment is active, and
no field of an inactive segment is accessed. The first byte of field f of
segment i is at the address below, computed modulo 2^64. Index values are
zero-extended.

.. list-table:: Field address
   :header-rows: 1
   :widths: 22 78

   * - form
     - address of field f of segment i
   * - ``FormUnit``
     - ``base`` + k × S
   * - ``FormStrided``
     - ``base`` + i × ``stride`` + f × S
   * - ``FormIdxUnord``, ``FormIdxOrd``
     - ``base`` + index[i] + f × S

Element i of the index group (index[i]) is SI bytes, little-endian, at
byte (i × SI) mod 64 of index register (i × SI) div 64. A field occupies
S consecutive bytes from its address. A field whose own bytes pass the top
of the 64-bit address space (its address plus S exceeds 2^64) is a wrapping
field and faults (see Faults). Every other field is performed at any
alignment, including one that crosses a line or a page.

Register rows
~~~~~~~~~~~~~

The registers of a destination or source group are numbered 0 to
NF × EMUL - 1 and are called rows. The rows are field-major, so the rows of
field 0 come first, then those of field 1, and so on, as the vector
specification places field f in register group vd + f × EMUL.

.. list-table:: Bytes of field f of segment i
   :header-rows: 1
   :widths: 22 78

   * - item
     - value
   * - row
     - f × EMUL + (i × S) div 64
   * - first byte in the row
     - (i × S) mod 64
   * - byte order
     - byte b of the field (from its address) is row byte first + b

The body bytes of an instruction are the bytes of its active fields. A
mask load or store uses row 0 only, and whole-register forms use rows 0 to
EMUL - 1.

Operands
--------

The block reads the mask (v0), the index registers and the store data
through the operand port, and the core answers each request with the named
register in request order.

.. list-table:: ``lsu_opreq_t``
   :header-rows: 1
   :widths: 14 20 66

   * - field
     - type
     - meaning
   * - ``tag``
     - ``tag_t``
     - instruction tag
   * - ``kind``
     - ``lsu_op_kind_e``
     - ``OpMask`` (0): v0. ``OpIndex`` (1): a register of the index group.
       ``OpData`` (2): a row of the store data group
   * - ``vreg``
     - ``reg_idx_t`` (3 bits)
     - register within its group: 0 for the mask, 0 to IEMUL - 1 for an
       index register, the row for store data

.. list-table:: ``lsu_opdata_t``
   :header-rows: 1
   :widths: 14 20 66

   * - field
     - type
     - meaning
   * - ``data``
     - ``vreg_t`` (512 bits)
     - the register, byte 0 in bits 7:0

Unless it is killed first, a masked instruction requests the mask once, a
store requests every row of its source group once, and an indexed
instruction requests every register of its index group once, each group in
increasing register order. An indexed instruction may also request an index
register again to form the tval of a fault, at any time once it has the
fault, even before it has requested its whole index group. Requests of
different instructions may interleave.
Every request taken must be answered, also for a killed instruction, whose
data the block takes and drops. A store, masked or indexed instruction can
still request a row, the mask or an index register that it no longer needs
after its completion record is taken, until its tag is given again. The core answers them as any other,
and their data is not used. ``opreq_ready_i`` and ``opdata_valid_i`` may
be low in any cycle. ``opdata_ready_o`` is high in every cycle from the second
cycle after reset, because the block requests no register that it has no room
for.

The core must keep v0, the index group and the store data group of an
instruction unchanged from its acceptance until its completion record is
taken or it is killed.

Translation ports
-----------------

The element, result and fault ports carry ``elem_req_t``, ``result_t`` and
``fault_t`` of ``cvt_pkg`` with the meaning and obligations given in the
Chaco-VTLB interface specification, sections Element port, Address
generator obligations, Result port and Fault port. The block keeps every
address generator obligation. It takes results and fault records in the
order they are sent, and ``result_ready_o`` and ``fault_ready_o`` may be low
in any cycle. The context and fence ports of the translation unit are driven
by the core, not by this block.

.. list-table:: Element beat fields as sent
   :header-rows: 1
   :widths: 18 82

   * - field
     - value
   * - ``tag``
     - the instruction's tag
   * - ``store``, ``fof``
     - ``store`` and ``fof`` of the instruction
   * - ``size``
     - ``eew``
   * - ``lane[i].idx``
     - field index k
   * - ``lane[i].va``
     - field address
   * - ``last``
     - set on the instruction's last beat

Beats of one instruction carry up to eight fields in increasing field
order, and how fields are packed into beats is free. The fields sent depend
on the form.

* Strided and indexed forms send every active field.
* ``FormUnit`` sends the page leaders only. The leader of a 4 KiB page is
  the lowest active field that has a byte in the page. A field that crosses
  into a page leads it unless a lower active field already has a byte there,
  and a field that leads two pages is sent once.

Every other field of a ``FormUnit`` instruction lies in a page whose leader
was translated, and its physical address is the leader's physical page
(``pa``, or ``pa2`` for the leader's second part) with the field's page
offset. The lowest faulting field of such an instruction is therefore always
a leader. For example, a load of 16 fields with S = 8 and ``base`` 0x1ffc
sends field 0 alone (0x1ffc to 0x2003), which leads pages 0x1000 and 0x2000.
With field 0 masked off, field 1 (0x2004) leads page 0x2000 and is the only
field sent, and page 0x1000 has no leader.

A store sends no beat before it is committed. An instruction with no active
field (``evl`` 0, ``vstart`` at or above ``evl``, or every segment masked
off) sends exactly one beat, an empty last beat, a store only after its
commit. An instruction ends early with an empty last beat, if its last beat
has not been sent, after a fault found inside the block (see Faults) or a
kill. The fields it sent are then the lowest ones in field order, and every
field below a fault found inside the block has been sent.

Memory
------

Memory port
~~~~~~~~~~~

.. list-table:: ``lsu_mem_req_t``
   :header-rows: 1
   :widths: 14 22 64

   * - field
     - type
     - meaning
   * - ``store``
     - ``logic``
     - 1 for a line write, 0 for a line read
   * - ``line``
     - ``line_t`` (50 bits)
     - physical address bits 55:6
   * - ``be``
     - ``line_be_t`` (64 bits)
     - bytes to read or write, bit j for byte j of the line
   * - ``data``
     - ``line_data_t`` (512 bits)
     - write data, byte j in bits 8j+7:8j. Zero on a read
   * - ``lid``
     - ``lid_t`` (5 bits)
     - load identifier. Ignored on a write

.. list-table:: ``lsu_mem_rsp_t``
   :header-rows: 1
   :widths: 14 22 64

   * - field
     - type
     - meaning
   * - ``lid``
     - ``lid_t``
     - identifier of the load answered
   * - ``data``
     - ``line_data_t``
     - the line. Bytes outside the request's ``be`` are ignored
   * - ``err``
     - ``logic``
     - access error, with ``data`` ignored

Every request has at least one byte enabled, and every enabled byte belongs to
an active field below every fault of the instruction that was reported before
the cycle in which the request is first offered. Only a load response error
can be reported in that same cycle below a request that is then sent. A
translation record with Trap or Trim is reported at its transfer, a PMP deny
of a request of one part at its answer, a load response error at its transfer
(at the lowest field of its request) and a wrapping field at the instruction's
acceptance. A load identifier is used by one outstanding load at a time and is
reused only after its response is transferred, so at most ``Cfg.load_ids``
loads are outstanding. A response whose identifier has no load outstanding is
a protocol violation.

Data cache contract
~~~~~~~~~~~~~~~~~~~

The data cache behind the memory port must behave as follows.

#. It accepts requests in the order offered, and performs them in that
   order. A load returns the line as it stood at its acceptance, with every
   store accepted earlier and no store accepted later.
#. It may answer loads in any order and after any latency, and must hold up
   to 32 loads outstanding or keep ``mem_req_ready_i`` low.
   ``mem_req_ready_i`` may be low in any cycle.
#. Stores are posted and get no response. A store writes the enabled bytes
   of its line only.
#. A store accepted at the memory port is performed. Every access that the
   data cache accepts in a later cycle, on any of its ports, sees it. This
   includes scalar loads and stores and the translation unit's page walks
   and A and D updates.
#. A response must be held while ``mem_rsp_ready_o`` is low.

Lines and parts
~~~~~~~~~~~~~~~

A field part is the bytes of one field within one 64-byte line. A field that
crosses a line has two parts, the second starting at the line boundary, and
a field that crosses a page also crosses a line. Every part of a field is
read or written by exactly one request, and two parts of one field are never
in one request.

``FormUnit`` instructions are served line by line. Each request covers one
line of the instruction's contiguous run with the bytes of its active fields
enabled, and the lines are requested in increasing address order. A line
that holds a field at or above a fault of the instruction may instead be
requested one field part at a time. A line that one instruction shares with
the next is requested by each. Strided and indexed instructions are served
per field or per segment, and a request carries the parts of the fields that
lie in its line, in field order. In strided and ordered indexed
instructions only fields of one segment share a request. In unordered
indexed instructions up to ``Cfg.coalesce`` consecutive fields that lie in
one line may share one request, whatever their offsets in the line. How
fields are grouped into requests is otherwise free, and a testbench checks
the memory contents and register writes rather than the request sequence.

PMP check
~~~~~~~~~

Every request is checked before it is sent. The check has no handshake. In a
cycle where ``pmp_valid_o`` is high, ``pmp_o`` names a physical range within
one line, and ``pmp_deny_i`` answers it in the next cycle. The answer in a
cycle after one without ``pmp_valid_o`` is ignored.

.. list-table:: ``lsu_pmp_req_t``
   :header-rows: 1
   :widths: 14 22 64

   * - field
     - type
     - meaning
   * - ``pa``
     - ``pa_t``
     - physical address of the first enabled byte
   * - ``count``
     - 7 bits
     - bytes from the first to the last enabled byte, 1 to 64
   * - ``store``
     - ``logic``
     - 1 for a write

The range checked for a request is from its first to its last enabled byte.
A request is sent only if that range was allowed. Bytes cut from a request
after its check, at or above a fault (see Faults), are not checked again, so
such a request is sent within the range checked. When the range of a
request of several field parts is denied, the request is checked again one
part at a time in field order. The parts below the first denied one are
sent, and the first denied part faults. A denied request of one part faults
that part.

The answer must depend only on the range, the access type and the PMP
configuration, and an allowed range must have every sub-range allowed, as
the PMP rules of the RISC-V privileged specification give. The core keeps
the PMP configuration unchanged while an instruction is in flight.
``pmp_deny_i`` must come from a register, because the block uses it early
in the cycle: a load request can be offered at the memory port in the cycle
in which its answer arrives. A field part is therefore performed only if
its own range is allowed.

Ordering
--------

Within the block, memory requests are sent in program order across
instructions and in field order within one instruction. With the data cache
contract, a vector load never reads a line before an older vector store has
written it, and a vector store never writes a line before an older vector
load has read it. No check between vector accesses is needed.

Loads run speculatively. A store sends nothing to translation before its
commit, because a store translation may set D. A store waiting for its commit
holds every younger instruction at the element port.

.. list-table:: Ordering against the scalar core
   :header-rows: 1
   :widths: 34 66

   * - pair in program order
     - rule
   * - scalar store, then vector load or store
     - a memory request of the vector instruction is offered only in a cycle
       after one in which its ``ord_clear_i`` bit was high
   * - vector store, then scalar load or store
     - the core holds the scalar access (hold rule below)
   * - vector load, then scalar store
     - the scalar store performs after it retires, and the load completes
       before that
   * - scalar load, then vector store
     - the core commits the vector store only after the scalar load has
       performed

``ord_clear_i[t]`` belongs to the instruction that holds tag t, from its
acceptance cycle on. The core raises it once every scalar store older than
that instruction has performed (been accepted by the data cache), and keeps
it high until the instruction's completion record is taken or the
instruction is killed. When it reuses tag t, the core must lower the bit by
the acceptance cycle unless every older scalar store has already performed.

``ord_pending_o[t]`` is high while tag t holds a store that may still make a
memory write. It rises in the cycle after the store's acceptance. It falls
only after the store's translation record has been transferred and every
write of the store has been accepted at the memory port, because the last
write is known only with the record, and it is low no later than the first
cycle in which the store's completion record is offered. It is low for
loads. After a kill, the bit of a killed store may be high or low until tag
t is given again.

Hold rule. From the dispatch of a vector store with tag t, the core holds
every younger scalar load and store until a cycle after the store's
acceptance cycle in which ``ord_pending_o[t]`` is low. The held access may be
accepted by the data cache in that cycle. Note that ``ord_pending_o[t]`` is
still low in the acceptance cycle itself, which does not end the hold. The
core need not wait for a store that is killed.

The core must also keep these rules for commit:

#. Commits come in program order. A store sends nothing to translation or
   memory before its commit. A load may be committed or not, and its commit
   only forbids its kill.
#. An instruction is committed only when the core knows that no older
   instruction will trap or be killed. An older instruction of this block
   can trap until its completion record is taken. A store committed while an
   older instruction still traps is performed anyway, or gets outcome Flush
   and is never performed. A testbench that injects no fault and no kill may
   commit at once, as the performance targets do.

Commit and kill
---------------

An instruction is in flight from its acceptance until its completion record
is taken (it retires) or it is killed. ``commit_valid_i`` pulses for one
cycle with the tag of the instruction committed, and a committed instruction
will not be killed. ``kill_valid_i`` pulses for one cycle with a tag, and
that instruction and every younger one in flight are killed. Younger
instructions that have already retired are not affected. Commit and kill may
name an instruction from the cycle after its acceptance until it retires.
A commit or kill that names no instruction in flight, a kill of a committed
instruction, and a second commit of one instruction are protocol
violations. The core must not commit or kill a retired instruction, because
its tag may already belong to a new one. An instruction accepted in the
cycle of a kill is not killed by it, so the core must not offer a wrong-path
instruction in that cycle.

A kill stops every killed instruction.

#. A transfer of a killed instruction offered in or before the kill cycle (a
   beat, an operand request, a memory request, a register write, a
   completion record) stays offered until it completes and completes
   unchanged. From the cycle after the kill, nothing new of a killed
   instruction is offered.
#. A killed instruction that offered no beat sends nothing to translation.
   One that offered a beat completes that beat and then sends an empty last
   beat, unless the beat was its last. Its translation results and record
   are taken and dropped.
#. Its load responses and operand data are taken and dropped.
#. It gets no completion record, except one already offered at the kill,
   which the core takes and ignores.

First-beat hold. The translation unit has no kill input, so the trap of a
killed instruction still opens a flush window there. From the cycle after a
kill, no instruction offers its first beat until the translation record of
every killed instruction that offered a beat has been transferred. A
surviving instruction is therefore never flushed in the name of a killed one.
The hold costs time only after kills.

Completion
----------

.. list-table:: ``lsu_cpl_t``
   :header-rows: 1
   :widths: 14 20 66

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
     - ``lsu_cause_e``
     - exception cause
   * - ``tval``
     - ``va_t``
     - faulting virtual address
   * - ``idx``
     - ``elem_idx_t``
     - vstart for a trap, new vl for a trim, in segments

.. list-table:: Completion record contents
   :header-rows: 1
   :widths: 14 24 26 36

   * - outcome
     - ``cause``
     - ``tval``
     - ``idx``
   * - Complete
     - 0
     - 0
     - 0
   * - Trap
     - 4, 5, 6, 7, 13 or 15
     - of the reported fault
     - segment of the reported fault (vstart)
   * - Trim
     - of the trimming fault
     - of the trimming fault
     - segment of the trimming fault (new vl)
   * - Flush
     - 0
     - 0
     - 0

Every instruction that is not killed gets exactly one completion record.
Records are sent in any order. The record of an instruction is offered only
in a cycle after its translation record has been transferred at the fault
port, after the response of every load request it sent has been
transferred, and, for a store, after every memory write it made has been
accepted. It may be offered in the cycle in which its last register write
is transferred, but not before, so ``cpl_valid_o`` can depend on
``rfwr_ready_i`` in the same cycle. ``rfwr_ready_i`` must not depend on
``cpl_valid_o``.

No beat, memory request or register write of the instruction is offered
after its completion record has been offered. A trap is therefore never
reported while the translation unit can still flush in its name, and no
register of a finished instruction is written later.

Outcome Flush is given when the translation record has outcome Flush,
whatever else the block found. It names an instruction younger than a
trapping one that the core has not yet killed, and the core will kill it. A
committed instruction never gets outcome Flush while the core keeps the
commit rules. A flushed instruction has performed no memory access.

Faults
------

Sources
~~~~~~~

.. list-table:: Fault sources
   :header-rows: 1
   :widths: 22 14 24 40

   * - source
     - cause
     - field
     - ``tval``
   * - translation record, outcome Trap or Trim
     - 5, 7, 13, 15
     - the record's ``idx``
     - the record's ``tval``
   * - wrapping field
     - 4 load, 6 store
     - that field
     - address of the field
   * - PMP deny
     - 5 load, 7 store
     - the denied part's field
     - address of the denied part
   * - load response with ``err``
     - 5
     - the lowest field of the request
     - address of that field's part in the request

The address of a part is the virtual address of its first byte. For the
first part of a field it is the field address, and for the second part of a
field split at a line or a page it is the address of the line or page
boundary where that part starts. The translation unit gives the same
address for the second part of a field split at a page. The block forms the
tval of its own faults again from the instruction, with the index register
fetched again on the indexed forms.

A wrapping field is not sent to translation, and neither is any later field.
After any fault found inside the block (wrapping field, PMP deny, response
error) at field k, the instruction offers no new request with a byte of
field k or above from the cycle after the fault is reported, and ends with
an empty last beat if its last beat has not been sent.

Merging
~~~~~~~

The block keeps the lowest fault of each instruction across every source,
ordered by field index and, within one field, the first part before the
second. Its cause and tval are reported. The segment of the reported fault
is i = k div NF, and the outcome is:

.. list-table:: Outcome of the reported fault
   :header-rows: 1
   :widths: 40 60

   * - instruction
     - outcome
   * - not fault-only-first
     - Trap, ``idx`` = i
   * - fault-only-first, i = 0
     - Trap, ``idx`` = 0 (a translation Trim at a field of segment 0 is
       reported as a trap)
   * - fault-only-first, i > 0
     - Trim, ``idx`` = i

Segment 0 means segment index 0, not the first active segment, as the vector
specification words the fault-only-first rule. A fault-only-first load is
sent to translation with ``fof`` set, so a translation fault of it above
field 0 is a trim there and opens no flush window.

Effect on memory and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let k be the reported field, or the end of the instruction when it
completes. A store writes every active field below k exactly once,
including the fields of the faulting segment below k, and writes no other
byte, with one exception. When the reported fault is a PMP deny of the
second part of field k, the first part of field k lies in the line below
and may already have been written, because each part is a separate access
(as for a misaligned store performed in two parts). A load writes into every body byte of every active field below k the
value left by every older store in program order and by no younger one. The
vector specification, section Vector Load/Store Segment Instructions, allows
a subset of the faulting segment to be performed, and this block performs
exactly the fields below k.

A register write carries, in every enabled byte, the value that the
instruction loaded for that byte's own field. A load keeps every body byte
of the fields at or above k unchanged, with one exception that the vector
specification allows past a trap and past a trim. When the reported fault
is a load response error, a row whose own load responses had all been
transferred before the response with that error may hold, in bytes of
fields above k, the value at each such field's own address. A
byte of field k itself, and of any field whose access was not performed
(it did not translate, was denied by the PMP or read an error line), is
never enabled. The same holds for every outcome, and for the writes that a
killed load made before its kill.

A load request with bytes above a response error that is reported in the
cycle the request is offered may still be sent. Its data is never written to
a register.

D is exact with one stated exception. Translation may set D for a page that
a store field at or above a PMP-denied field would have written, because the
PMP check follows translation and translation keeps no state of this block.
Holding each new page until the PMP answer for the previous page would cost
one translation latency per page and miss the element targets. Translation
never sets D for a page of a field at or above a wrapping field, because that
field is never sent.

Register writes
---------------

.. list-table:: ``lsu_rfwr_t``
   :header-rows: 1
   :widths: 14 20 66

   * - field
     - type
     - meaning
   * - ``tag``
     - ``tag_t``
     - instruction tag
   * - ``vreg``
     - ``reg_idx_t``
     - row of the destination group (field-major)
   * - ``data``
     - ``vreg_t``
     - register data, byte 0 in bits 7:0
   * - ``be``
     - ``vreg_be_t`` (64 bits)
     - byte enables

A load writes each row of its destination group at most once, and only a
row that holds a body byte. The byte enables cover body bytes of fields
below the lowest fault known when the write is offered, so masked-off, tail
and prestart bytes are never written (undisturbed), which both the
undisturbed and the agnostic policies allow, and bytes at or above a fault
keep their value (see Effect on memory and registers). A row that holds a
body byte of a field below the reported fault, or of any field when the
instruction completes, is written exactly once. A row whose body bytes all
belong to fields at or above the reported fault may be written or not, and
so may every row of an instruction that is killed or ends with outcome
Flush. Rows may be written in any order, and no row is written after the
completion record is offered.
``rfwr_ready_i`` may be low in any cycle. Stores make no register writes.

Loads run before their commit, so a load that is later killed may already
have written rows. The core must direct register writes to storage that a
kill discards, such as renamed registers.

Tags
----

The instruction in slot s has translation tag s. Tags are given in ring
order (0, 1, 2, 3, 0, ...) and freed in ring order, so ``instr_ready_o`` is
high only while the next tag in the ring is free, and ``instr_tag_o`` shows
it. The first instruction after reset gets tag 0.

A tag becomes free only when all of these hold for the instruction that
held it:

#. it has retired (its completion record was taken) or been killed,
#. unless it was killed, it has requested every operand that it owes (see
   Operands),
#. if it offered a beat, its translation record has been transferred,
#. no load response of it is outstanding,
#. no operand request of it is offered and no operand data of it is
   outstanding,
#. no beat, memory request, register write or completion record of it is
   offered, other than a completion record and a last register write that
   are transferred in the cycle of the free.

The tag can be given to a new instruction from the cycle after it becomes
free.

A stale transfer therefore never lands in a new instruction's rows, mask or
record, and the translation unit's tag rule (Chaco-VTLB interface
specification, Address generator obligations, rule 6) is kept. Note that a
store's completion record does not wait for store data it no longer needs,
so its tag may free some cycles after the record.

Concurrent requests
-------------------

.. list-table:: Requests that meet on one address or resource
   :header-rows: 1
   :widths: 35 65

   * - case
     - outcome
   * - two fields of one coalesced store request on one byte
     - the byte holds the later field's data
   * - duplicate or overlapping addresses in an ordered indexed store
     - fields are written in field order, so the highest field's bytes
       remain
   * - duplicate or overlapping addresses in an unordered indexed or a
       strided store
     - as in an ordered store, the highest field's bytes remain. The vector
       specification leaves this order free, and the block gives field
       order
   * - duplicate addresses in a load
     - every field reads the same memory value
   * - two fields of one segment in one line
     - one request may carry both, with one part each, in field order
   * - a field or segment split at a line
     - the lower line is requested first. Each part is checked at the PMP
       port on its own range when its request is denied, and a fault on
       the second part reports the address of that part
   * - a load after a vector store to the same line
     - the load sees the store, because requests leave in program order and
       the data cache performs them in acceptance order
   * - a vector store after a vector load to the same line
     - the load returns the data from before the store
   * - one line in the run of two consecutive unit-stride instructions
     - each instruction requests it, in program order
   * - a kill in the cycle a transfer of a killed instruction is offered
     - a transfer offered in or before the kill cycle completes unchanged.
       Nothing new of the killed instruction is offered from the next cycle
   * - a commit and a kill in one cycle
     - both take effect. The kill must name an instruction younger than the
       committed one
   * - a kill in the cycle an instruction is accepted
     - the accepted instruction is not killed
   * - a kill while a killed instruction's completion record is offered
     - the record completes, and the core ignores it
   * - a first beat and a kill
     - no first beat is offered from the cycle after the kill until the
       records of the killed instructions that offered a beat are
       transferred
   * - ``ord_clear_i`` rising in the cycle a request is ready to leave
     - the request is offered in a later cycle
   * - a scalar access and an older vector store on one line
     - the core holds the scalar access (hold rule)
   * - a vector store to a page table and a later translation of that page
     - the translation unit's walks see the store once it is accepted. A
       translation made earlier, or a cached one, may use the old entry
       unless software fences between them, as the privileged
       specification says for implicit reads. The core sends the fence to
       the translation unit only after the store's ``ord_pending_o`` bit
       falls
   * - a response error and a PMP deny in one instruction
     - the lower field is reported, and within one field the first part
   * - two load responses in any order
     - each is matched to its request by its identifier

Reset
-----

The block has one reset domain, and it is reset together with its
neighbours: the translation unit, the data cache port and the register file
ports. Each of them holds transfers that name tags, load identifiers or
operand requests of the block, and a reset of the block alone would let them
be taken as transfers of new instructions. The neighbours must send, after
the reset, no translation result or record, load response or operand data
that belongs to a request made before it. Stores accepted by the data cache
before the reset are performed.

While ``rst_ni`` is low every valid and ready output is low (``instr_ready_o``,
``cpl_valid_o``, ``opreq_valid_o``, ``opdata_ready_o``, ``rfwr_valid_o``,
``elem_valid_o``, ``result_ready_o``, ``fault_ready_o``,
``mem_req_valid_o``, ``mem_rsp_ready_o``, ``pmp_valid_o``), and so is
``ord_pending_o``. Reset clears every slot, commit and kill state, load
identifier, credit and the ring pointers. The data buffer is not reset and
is never read without a valid slot.

A reset in mid-traffic drops every instruction in flight without a
completion record, and every tag is free after it. In the first cycle after
``rst_ni`` is released ``instr_ready_o`` is high with ``instr_tag_o`` 0, so
an instruction is accepted in that cycle.

Performance targets
-------------------

No latency is promised at any port beyond the targets. Unless a target
states otherwise, they are measured with Chaco-VTLB connected and every page
resident, a memory port that is always ready and answers every load after a
fixed latency of 6 cycles (a data cache hit, or 20 cycles where stated),
counted from the acceptance cycle of the request to the cycle its response
is offered, register file and operand ports that are always ready with operand
data three cycles after the request, and every instruction committed in the
cycle after its acceptance.

.. list-table:: Targets
   :header-rows: 1
   :widths: 60 40

   * - condition
     - figure
   * - unit-stride loads and stores, EEW 8 and 64, LMUL 8, line-aligned
       base, over 16 KiB
     - at least 56 bytes a cycle
   * - the same with the base misaligned by 3 bytes
     - at least 50 bytes a cycle
   * - unit-stride segment loads and stores, NF 2, 3, 4 and 8, EEW 8 and 32,
       over 8,192 fields
     - at least 7 fields a cycle
   * - strided and indexed loads and stores, LMUL 8, every element in a
       distinct line, 20-cycle memory, over 2,048 elements
     - at least 0.9 elements a cycle
   * - unordered indexed loads, LMUL 8, eight consecutive elements in one
       line, over 2,048 elements
     - at least 6 elements a cycle
   * - load latency, idle unit, one register
     - first register write at most 20 cycles plus the memory latency after
       acceptance
   * - store latency, idle unit
     - first memory write at most 16 cycles after commit
   * - clock
     - 333 MHz through the release flow

Element widths in the targets are given in bits, as in the vector
specification. A misaligned unit-stride run requests the line that one
instruction shares with the next twice, nine requests for eight lines of
data, so its figure is lower. Lines are not merged across
instructions. Four tags and the translation latency limit short instructions,
so the element targets are measured at LMUL 8.

A store waiting for its commit holds every younger instruction at the
element port. This is a stated limitation.

Software view
-------------

The block has no registers that software addresses. It is controlled through
its ports by the vector unit and the core, so it has no register header.

Protocol checks
---------------

Assertions in the block flag these protocol violations: an instruction that
breaks the limits of Forms, a commit or kill that breaks the rules of Commit
and kill, an operand data transfer with no request outstanding, a memory
response whose identifier has no load outstanding, and an input payload or
valid that changes before its transfer.

Protocol model results
----------------------

The ordering protocol is model-checked with ``make model`` in two Murphi
models, one of the messages between the core, the block, the translation
unit and the data cache, and one of the block's pipeline cycle by cycle
(first-beat hold, the two issue stages with the PMP answer, the tag free and
the ordering output). Their sizes, what they leave out and their runs are
given with the models. The runs found no error with the rules of this
specification, and each of the following rules was shown to be needed by a
variant of the model without it, which fails.

.. list-table:: Rules confirmed by the protocol models
   :header-rows: 1
   :widths: 45 55

   * - rule
     - failure without it
   * - no first beat from the cycle after a kill until the record of every
       killed instruction that offered a beat is transferred, counting a
       beat offered but not taken in the kill cycle
     - a committed store behind a killed gather is flushed by the gather's
       trap and never performed
   * - the hold ends only in the cycle after the last such record
     - a first beat offered in the record's own cycle is flushed
   * - a completion record waits for the instruction's translation record
     - after a PMP deny the handler's first store is flushed by a later
       translation trap of the same load
   * - the core commits only when no older instruction can trap or be killed
     - a committed instruction has to be killed
   * - a tag is freed only after its record, its last load response and its
       last accepted write, with nothing of it in the issue stages
     - a result, response or write lands in the tag's next instruction, or a
       store is never performed
   * - the core keeps ``ord_clear_i`` high until the instruction retires or
       is killed
     - a store held at the ordering gate is never sent
   * - ``ord_pending_o`` falls in the cycle after the last write is
       accepted, not in the same cycle
     - a held scalar load is accepted with the last write and misses it
   * - the second issue stage drops a request of an instruction whose fault
       was recorded in an earlier cycle
     - a store field above a PMP-denied field is written

The message model keeps a tag until the instruction is both committed and
completed. This specification frees the tag at retirement instead and
forbids the core to commit or kill a retired instruction, which closes the
same race, because a retired load's register writes are then discarded by
the core itself (see Commit and kill). Each failing variant is the source of
a directed test of the block testbench.
