Microarchitecture
=================

Simancas-NPU is built from ten units that meet at the ports of
``smn_npu_top``. Each internal boundary has a contract that states what a
signal means, when it may change and which side owns the state behind it.
The block's own ports, registers and memory formats are specified in the
Simancas-NPU interface specification, and every unit follows the arithmetic
given there.

Every unit runs on ``clk``. The register file, the descriptor ring head and
tail, the fault log and the part of the DMA that tracks outstanding AXI
transactions are reset by ``rst_n`` alone. Every other unit is reset by
``engine_rst_n``, which the error manager drives low while ``rst_n`` is low and
for one cycle at the end of a software engine reset.

Reset domains
-------------

========================  ================  ====================================
unit                      reset             state kept through an engine reset
========================  ================  ====================================
``smn_regs``              ``rst_n``         everything
``smn_cmdq``              both              ring head, completion counters
``smn_errmgr``            ``rst_n``         fault log sequencing, halted flag
``smn_dma``               both              outstanding counts, orphans, W channel
``smn_cmdproc``           ``engine_rst_n``  none
``smn_spad``              ``engine_rst_n``  none (contents are swept)
``smn_array``             ``engine_rst_n``  none
``smn_accum``             ``engine_rst_n``  none (banks are swept)
``smn_requant``           ``engine_rst_n``  none
``smn_softmax``           ``engine_rst_n``  none
``smn_layernorm``         ``engine_rst_n``  none
========================  ================  ====================================

Scratchpad ports
----------------

Every requester reaches the scratchpad through its own port. A port carries a
request with ``*_req_valid`` and ``*_req_ready`` and, for reads, a response
with ``*_rsp_valid``.

============  ===========  ======  ===============================================
port          requester    width   access
============  ===========  ======  ===============================================
``str``       array        32 B    read, activation stream
``tld``       array        64 B    read, tile loader (``tld_req_wide`` selects 64 B)
``rqr``       requantizer  32 B    read, residual rows and the GELU table
``rqw``       requantizer  64 B    write with byte strobes, output rows
``smx``       softmax      32 B    read and write with byte strobes
``lnm``       layer norm   64 B    read and write with byte strobes
``dmaw``      DMA          32 B    write, whole words
``dmar``      DMA          32 B    read
``erw``       error        8 B     write, a word of zero with valid check bits
              manager
============  ===========  ======  ===============================================

The request address is a scratchpad byte address whose bits [2:0] are zero. A
32-byte request covers four consecutive lanes starting at the lane in address
bits [5:3], and a 64-byte request covers eight. Lanes past lane 7 wrap to
lane 0 of the next row in address order, which for the last row of a group
is row 0 of the next group. Byte ``i`` of the data bus is the byte at the
request address plus ``i``. A request is granted on all its lanes in one
cycle. No enabled lane of a request lies past the last row of group 7 or of
the parameter store.

The array's two read ports carry a lane enable (``str_req_lanes``, four bits,
and ``tld_req_lanes``, eight bits, bit ``i`` for the lane that holds bytes
``8i`` to ``8i+7`` of the data bus). A lane that is not enabled is not part
of the request. It is neither granted, read nor checked, it never wraps, and
its bytes return zero. The stream and the tile loader enable only the lanes
that hold bytes of the rows and head slices of their step, so a double-bit
error in a word that the step does not use raises no fault.

Handshake
~~~~~~~~~

Each port has a request buffer of two entries. ``*_req_ready`` is a register
output. It is high when the buffer will have a free entry in this cycle,
whatever arrives, and it can be high while ``*_req_valid`` is low. A request
is accepted in every cycle in which ``*_req_valid`` and ``*_req_ready`` are
both high. A requester raises ``*_req_valid`` without waiting for ready and
holds it with the address, data, strobes and lane enables unchanged until the
request is accepted. No output of the scratchpad depends on any of its inputs
in the same cycle.

Ports are not ready while the initialization sweep runs. ``sweep_done`` rises
when every bank and the parameter store hold zero with valid check bits, and
stays high until the next engine reset. Ready falls in the cycle after
``engine_rst_n`` falls, so a handshake in the first cycle of a reset is lost
together with the requester's own state, which the same reset clears.

A request is decoded into its banks, its rows, its wrap into the next row or
group and its merged lanes as it enters the buffer. The head of the buffer
holds the decoded request and feeds the banks in the cycle of its grant, so a
request that enters an empty buffer can be granted in the cycle after its
handshake. The entries have no reset, so an entry holds only the fields that
its port can vary, and the head forms the others from the port's fixed width,
direction and strobes.

Responses and acknowledgements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Read data returns on ``*_rsp_valid`` exactly once for every accepted read, in
request order per port, four cycles after the grant. The shortest delay from
the handshake is therefore five cycles (``SMN_SPAD_RD_LAT``), and the delay
grows with every cycle that the request waits in its buffer. There is no
upper latency and no backpressure on responses. A requester matches each
response to its request in order and presents a read only when its own
return buffer has room for the data of every read it has outstanding.
``*_rsp_poison`` is set when any lane of the response held a double-bit
error. The scratchpad reports the error itself, so a requester only needs the
flag where data could leave the block (the DMA).

A write lane whose eight strobes are all set is written directly. A lane with
some strobes set is merged by an atomic read-modify-write inside the bank
controller. A lane with no strobe set is not part of the request at all, so
it is neither granted nor wrapped into the next row. If the read half of a
read-modify-write finds a double-bit error, the bank raises the event for the
requester and still writes the word, with the new bytes, zeros in the other
bytes and valid check bits. The retry then finds a clean word. Each write
port pulses ``*_wack`` once for every accepted write, in request order, after
the write has reached its banks, as described under write acknowledgements.

Requests of one port reach the banks in the order of their handshakes.
Requests of different ports are ordered only by their grants, so a request
accepted on one port can reach a word ahead of a request accepted earlier on
another port. A requester that relies on such an order waits for the write's
acknowledgement. The DMA makes a weight block readable only after the
acknowledgement of the block's last write for this reason.

The scratchpad does not see an abort, and an accepted request is never
withdrawn. After an abort the buffered reads are still granted, return their
data, which the requester drops, and report their double-bit errors as events
like those of any other read. The buffered writes are written and
acknowledged. A requester may drop ``*_req_valid`` on an abort only for a
request that was not yet accepted.

Addresses with bit 20 set go to the parameter store, which is one bank of
2,048 words. A parameter-store request moves one 64-bit word, at bytes 0 to 7
of the data bus, and uses only strobes 0 to 7. The DMA writes a 32-byte beat
into the parameter store as four word requests.

Each cycle the scratchpad reports how many single-bit errors it corrected
(``ecc_corr_inc``) and the byte address of one of them (``ecc_corr_addr``).

Grant
~~~~~

In each cycle the scratchpad grants the buffer heads, oldest first. A head is
eligible while its port has room (see the event queues below) and the ports
are open. An eligible head is granted unless a read-modify-write holds one of
its banks or an older eligible head uses one of them. A read-modify-write
holds its banks for the three cycles after its grant. The bank controllers
register this from the grant and their first two stages, so the grant reads
only registers: the heads, their age order, the busy flags of the banks and
the room of the ports.

A head joins the age order in the cycle in which it becomes the head, behind
every head already there. Heads that join in the same cycle are ordered by
port number. A head leaves the order when it is granted, so the next request
of a port that asks in every cycle joins at the back. A head also leaves
when its port loses room, and then joins again at the back. The parameter
store is granted by the same rule. The scrubber takes the store only in a
cycle in which no eligible head asks for it.

A port that asks in every cycle, and whose heads find their banks free, is
granted in every cycle and keeps one request a cycle, because a granted head
is replaced in the next cycle by the request accepted with it.

The wait bound follows from the age order. Consider a head and the eligible
heads ahead of it when it joins:

- Every head that joins later is younger and never takes a bank of an older
  waiting head, so only the heads ahead of it and the read-modify-writes
  granted before it joined can hold its banks.
- In every cycle the oldest of it and the heads ahead of it is granted,
  unless a read-modify-write holds one of that head's banks.
- A read-modify-write granted before the head joined holds its banks for at
  most the first three cycles, and each one ahead of it for three cycles
  after its grant.

A head with ``n`` heads ahead of it, ``m`` of them read-modify-writes,
therefore waits at most ``3 + 3m + n`` cycles while eligible and is granted
in the cycle after. The scrubber's corrections count among the
read-modify-writes granted before, since the scrubber never takes the store
from an eligible head. Of the nine ports, only ``rqw``, ``smx`` and ``lnm``
issue read-modify-writes, so ``n`` is at most 8 and ``m`` at most 3, and a
head waits at most 20 cycles. A request that enters a buffer behind another
head waits for that head first, and both counts start again together when
the port loses room, so a request waits at most 41 cycles in its buffer
before its grant. A requester waits at most 21 cycles for ready.

The scratchpad keeps one event queue of eight entries for each port that
reads, the read half of a read-modify-write included, and one for the
scrubber, and presents their events oldest first. An entry holds one request
with the mask of its lanes that found a double-bit error, and is presented as
one event for each of those words, lowest address first. A head is granted
only while its port's queue has room for an event of every request of that
port still in the bank pipeline and of one more. The room is registered from
the counts of the next cycle, which include the grant of this cycle. A port
that asks in every cycle has four requests in the pipeline, so it keeps its
rate while its queue holds up to three entries. The scrubber issues a check
only with room in its queue. An event is therefore never dropped, and a port
whose events are not taken stalls. ``idle`` is high when no request is
buffered, no event is queued or presented, no request of a port is in the
bank pipeline or about to post its event, and every write has been
acknowledged. The scrubber's checks do not count, because the scrubber never
stops, and its events are of class 1.

Event ports
-----------

A unit reports a fault with ``ev_valid`` together with ``ev_code``
(``SMN_EV_*``), ``ev_unit`` (``SMN_UNIT_*``) and ``ev_addr``, and holds all four
unchanged until the cycle in which ``ev_ready`` is high. A unit that finds
more faults than it can hold queues them or stalls the work that finds them,
and never drops one, the accumulator's count below excepted. Its ``idle``
output stays low while it holds an event or has one in its pipeline, so a
drain cannot end ahead of an event of the attempt it drains. The class of an
event is bits [6:4] of its code.

The error manager has one event input per source. Events taken in the same
cycle are logged in source order. The softmax and layer-norm units have no
source of their own, because the scratchpad reports their faults.

======  ==================  ===================================================
source  unit                events
======  ==================  ===================================================
0       command queue       ``BAD_DESC``, ``MASK_EMPTY``, ``RECORD_ERR``
1       command processor   ``BAD_INSTR``, ``NO_FIT``, ``NOT_BUILT``
2       DMA                 AXI errors and time-outs, ``CRC_MISMATCH``,
                            ``TAG_MISMATCH``
3       scratchpad          ``ECC_DOUBLE`` with the requester's unit,
                            ``SCRUB_DOUBLE``
4       accumulator         ``PSUM_PARITY``
5       watchdog            ``WATCHDOG``, inside the error manager
======  ==================  ===================================================

``ev_ready`` is the same for every source and depends only on registers of
the error manager. It is high while the manager's queue has room for the
events of one more cycle. The queue holds the events of four cycles behind
the cycle being logged, and the manager logs one event per cycle. In a cycle
with ``ev_ready`` high every presented event is taken. ``ev_ready`` falls
only after bursts from several sources have filled the queue, and an event
then waits at most 40 cycles (five cycles of up to eight events) before it is
taken. An event of class 0 is taken and discarded.

The scratchpad stalls a port whose events are not taken, so it never drops
one. The accumulator cannot stall the array. It holds one event on its
output and one more behind it, reports a parity fault found while both are
full on ``ev_dropped`` (events dropped in this cycle, widened to 4 bits at
the top level), and keeps ``idle`` low in the cycle of a drop. The register
file adds the count to ``FAULT_DROPPED``. The error manager takes a drop while an
attempt runs as a class 2 fault of that attempt that is not logged, and a
drop from the start of an attempt to the end of its drain makes the
attempt's error rewrite incomplete.

Write acknowledgements
----------------------

Every write port of the scratchpad (``rqw``, ``smx``, ``lnm``, ``dmaw``) has
a ``*_wack`` output that pulses once for every accepted write request, in
request order, when every lane of it has been written into its bank. For a
lane merged by a read-modify-write, the pulse comes only after the event of a
double-bit error found by the read half, if there was one, has been taken by
the error manager. A unit reports a step or pass done only after the
acknowledgement of its last write, so an event of the step always reaches the
error manager before the step completes and BOUNDARY or END can pass.

The scratchpad holds back every acknowledgement until the error manager has
taken all events posted up to those of the write's check stage, from any
port, which are posted in the cycle after it. A read is checked before its
data returns, so the events of every read whose data a unit has received
before it requests its last write are taken before that write is
acknowledged, too. A write port has at most eight granted writes waiting
for their acknowledgements, and its buffer head is not granted while it has
eight, so at most ten accepted writes of a port wait at once.

The delay from the handshake to the acknowledgement is not fixed. It grows
while the write waits in its port's buffer for its grant and while events
are held back. A unit therefore counts its acknowledgements against its
accepted writes and never times them. The writes of an aborted step are
still written and acknowledged, and a unit keeps counting them until the
last one has come back.

The DMA counts the acknowledgements on ``dmaw_wack`` one for each write,
weight writes included, and gives the ``ld_done`` of a LOAD or LOAD_PARAM
two cycles after the acknowledgement of that command's last write, or
later while a DMA event holds it back. A LOAD_PARAM writes each beat as four
word requests, and each of them is acknowledged. When the last beat of a
LOAD came back with an error response and was not written, its done waits
for the acknowledgements of every write made before it. An aborted LOAD
gives no done. The same count holds back the ``wt_block_ok`` of a weight
block and the ``wt_done`` of a weight load and keeps the DMA's ``idle`` low
(see DMA commands), so it is zero when an engine reset clears it together
with the scratchpad.

Error rewrite port
------------------

The error manager writes a word of zero with valid check bits through the
scratchpad's ``erw`` port (``erw_req_valid``, ``erw_req_ready``,
``erw_req_addr``, a byte address with bits [2:0] zero). It uses the port only
during a drain, to clear the words whose double-bit errors were reported in
the failed attempt, before a retry starts. The request follows the rules of
every port: ``erw_req_valid`` and the address are held until the handshake,
and each request writes one word. A rewrite raises no event, because it
writes whole words.

The error manager collects the address of every ``ECC_DOUBLE`` event it logs
between the start of an attempt and the end of its drain, whatever the
event's unit and secondary bit, in a list of eight distinct word addresses
(``SMN_ERW_DEPTH``). An address already in the list is not added again. A
ninth distinct address, or a nonzero ``ev_dropped``, marks the list
incomplete. The list is cleared when the drain ends and when an attempt
starts.

The rewrite starts once the drain is quiet, that is when the abort has been
high for two cycles, every unit is idle, no source holds an event and the
queue is empty. The scratchpad is not idle while a port buffer holds a
request, so by then every request accepted before the abort has been
served, and the events of its reads have been taken and logged with the
drained attempt.
The manager then requests every listed word in order, and the drain ends in
the first cycle in which the last request has been accepted and the units,
the scratchpad included, are idle again. The last word has then left the
``erw`` buffer and been written. With an empty list the drain ends in the
first quiet cycle. An incomplete list turns a drain that would have retried
into a retirement with ``FAILED``.

Error manager
-------------

The error manager is the only unit that decides a drain's outcome. It takes
events, logs them, closes the write gate, drives ``engine_abort`` and
``engine_rst_n``, and retires every job.

A job-fatal event taken while an attempt runs, the watchdog, a drop, a
software abort or an engine reset request starts a drain. The write gate
closes and ``engine_abort`` rises in the next cycle, also while the command
queue is still fetching the descriptor or the mask. The drain ends under the
conditions of the error rewrite port above, which include ``idle`` of the
command queue, the command processor, the DMA, the array, the accumulator,
the requantizer and the scratchpad.

The watchdog acts in the cycle in which it fires, whatever the log queue
holds. It becomes the attempt's first fault if the attempt has none, and
decides the drain like any class 2 event. Its log entry, however, is queued
like a unit's event, in the first cycle with room, behind the events taken
in that cycle. The entry is never secondary and carries the drained
attempt's number, because the watchdog fires only while an attempt runs and
the drain cannot end before the entry is logged.

Events carry no attempt number. The idle rule is enough to keep the
attempts apart. A unit keeps ``idle`` low while an event is in its pipeline
or held, so every event of the drained attempt is taken and logged before
the drain ends, as secondary and with the drained attempt's number. This
includes the events of reads that were accepted before the abort and
granted after it, because an accepted request is never withdrawn. Every
event taken after ``job_restart`` belongs to the new attempt.

A job whose END completes retires without waiting for ``idle``, and no
event of it can be left in a unit for the next job. Until a fault of class 2
or higher is taken, the sources present at most one loggable event a cycle
(the scrubber's), so ``ev_ready`` stays high and every event is taken in
the cycle in which it is first presented. Each unit presents the events of a
step before the completion that END waits for:

* The scratchpad holds back a write acknowledgement until every event
  posted up to the write's check stage has been taken, and a step's reads
  are checked before its last write is requested.
* A STORE never issues a beat that came back poisoned.
* The DMA holds back ``ld_done`` and ``st_done`` while it holds an event. A
  failed weight block gets no ``wt_block_ok``, and END does not pass after
  a program fetch error.
* The accumulator presents a parity fault within two cycles of the read
  that found it, well ahead of the acknowledgement of that row's output
  write.
* A decode fault stops the ports before END is decoded.

``RECORD_ERR`` comes with ``retire_done`` and is taken during the
retirement of its own job.

The error manager raises ``engine_resetting`` in the cycle of the request
itself (``sw_engine_reset``), one cycle ahead of its own register, so the
command queue decides no descriptor fetch in that cycle. The reset meets a
job only when ``job_active`` is already high in the request cycle, and no
job becomes active again before the sweep ends.

An engine reset, requested while no job is active or after the job it met
has retired, waits until the DMA and the scratchpad are idle, with every
port buffer empty, and no source holds an event before ``engine_rst_n``
falls. The port buffers and the units that hold events are in the engine
reset domain, so an earlier reset could drop a buffered request or a held
event. A drain waits for the same before a retry, as part of its quiet
condition.

Events taken from the reset request until ``engine_rst_n`` falls belong to
the work that the reset aborted, those of the request cycle included. They
are logged as secondary with their own codes and are never engine-fatal,
whatever their class. They neither halt the engine nor become the first
fault of the job that the reset met, whose status stays ``ENGINE_RESET``. A
watchdog that would fire in the request cycle does not fire, because the
reset ends the attempt. Only a class 4 event taken after ``engine_rst_n``
has fallen, while the reset's own sweep runs, is a fault of the reset. It is
logged as ``RESET_FAULT`` and leaves ``HALTED`` set when the sweep ends.

Step window
-----------

The command processor decodes the program in order and places every decoded
step in a window of eight entries, whether or not the unit that runs it can
take it yet. An entry holds the step's scratchpad ranges (two read ranges
and one write range) and, for LOAD and STORE, its memory range. A step is
compared with every entry in the window as it enters, and since all of them
are older, it records each one that it conflicts with.

=========================  ==============================================
conflict                   older entry and entering step
=========================  ==============================================
read after write           a read range of the step meets the entry's
                           write range
write after read           the step's write range meets a read range of
                           the entry
write after write          the two write ranges meet
memory order               LOAD or STORE memory ranges meet and at least
                           one of the two is a STORE
fence                      either of the two is BOUNDARY or END
=========================  ==============================================

Steps are started through the port of the unit that runs them. Each port
starts its oldest step that has not started as soon as no entry recorded by
that step still holds it back. Steps of one port therefore start in program
order, and a waiting step holds back only the later steps of its own port.
The oldest step in the window has recorded no entry that is still present,
so it never waits on the scoreboard and a window full of waiting steps
cannot deadlock.

==========  ======================  =========================================
port        steps                   taken by
==========  ======================  =========================================
``ld``      LOAD, LOAD_PARAM        DMA ``ld`` command port
``st``      STORE                   DMA ``st`` command port
array       GEMM, QK, AV            tile sequencer, one step at a time
``sx``      SOFTMAX                 softmax unit
``ln``      LAYERNORM               layer-norm unit
fence       BOUNDARY, END           the command processor itself
==========  ======================  =========================================

An entry holds back the steps that recorded it for a range conflict until
its scratchpad ranges are released, and for memory order or a fence until
it completes. It is freed when its step completes.

=====================  ==========================  ========================
step                   scratchpad ranges released  step completed
=====================  ==========================  ========================
LOAD, LOAD_PARAM       ``ld_done``                 ``ld_done``
STORE                  ``st_read_done``            ``st_done``
GEMM, QK, AV           last ``pass_done``          last ``pass_done``
SOFTMAX, LAYERNORM     ``sx_done``, ``ln_done``    ``sx_done``, ``ln_done``
=====================  ==========================  ========================

A step that waits on an entry starts in the cycle after that entry releases
or completes, and consecutive steps of one port are offered in consecutive
cycles, so the DMA's command queues receive back-to-back LOADs and STOREs.

A LOAD or LOAD_PARAM also waits until the first sub-stage of every older
GEMM has passed its checks. The DMA issues load bursts ahead of weight
bursts, so loads that ran far ahead would otherwise delay the weights of the
GEMM that runs next. The job's input, which comes ahead of the first GEMM,
never waits for weights.

BOUNDARY and END take an entry as well. A fence records every entry in the
window and every later step records the fence, so a fence passes once every
earlier step has completed, write responses included, and no later step
starts before it has passed. BOUNDARY then makes the next instruction the
checkpoint. END also waits until no program fetch is outstanding and then
pulses ``job_end``.

A job-final event from decode stops every port. A command already valid on
a DMA or row-step port stays valid until it is taken or the abort comes. An
abort, a restart and ``job_start`` empty the window.

Weight prefetch
---------------

The weight prefetch runs ahead of the window. Decode hands the weight record
of every GEMM (address, tag, blocks, blocks per sub-stage) to the prefetch
as the GEMM leaves decode. The prefetch queues up to eight records besides
the one it walks, so it never holds decode back before the window is full.
It walks the records in
program order and issues one sub-stage at a time on the ``wt`` port into the
two weight halves in turn. It is held back only by a half that is not empty
yet, never by a step that waits in the window, because a job never writes
the memory that holds its weights. The tile sequencer takes the sub-stages
from the halves in the same order and starts on each block as soon as its
``wt_block_ok`` has arrived, which is only after the scratchpad has
acknowledged the block's last write (see DMA commands). The array can
therefore read one block of a half while the DMA still writes the next.

An abort, a restart and ``job_start`` empty the queue and both halves, so the
GEMMs from the checkpoint on load their weights again.

Tile commands
-------------

The command processor drives the array with tile commands. One command is one
K chunk of one pass, that is one stationary tile applied to ``tc_rows``
streamed rows. The fields are held while ``tc_valid`` is high and taken on
``tc_valid && tc_ready``.

=================  ============================================================
field              meaning
=================  ============================================================
``tc_mode``        ``SMN_MODE_8X4``, ``SMN_MODE_QK`` or ``SMN_MODE_AV``
``tc_bank``        partial-sum bank of the pass
``tc_first``       first K chunk of the pass, whose rows are written, not added
``tc_last``        last K chunk of the pass, after which the bank is full
``tc_w_addr``      address of the packed tile (8x4), of key row 0 of the group at
                   the chunk's first dimension (QK), or of key row 0 of the chunk
                   at the tile's first output dimension (AV)
``tc_w_pitch``     row pitch of K or V in bytes (QK and AV)
``tc_bias_en``     biases are read with this command (``tc_first`` of a GEMM)
``tc_bias_addr``   address of the block's ``NUM_PE`` 32-bit biases
``tc_x_addr``      stream address of row 0 of the chunk
``tc_x_pitch``     stream row pitch in bytes
``tc_rows``        rows streamed, 8 to 64
``tc_rows_valid``  rows below this are read, the others are zero
``tc_k_valid``     K lanes below this are used, in both operands
``tc_n_valid``     elements below this get stationary data, the others zero
=================  ============================================================

In 8x4 mode ``tc_k_valid`` is ``PE_MULTS`` and ``tc_n_valid`` is ``NUM_PE``.
In QK mode an element is one key, the stream lanes are head dimensions and
``tc_k_valid`` is the number of dimensions of the head left in the chunk
(at most ``PE_MULTS/2``). In AV mode an element is one output dimension, the
stream lanes are keys and ``tc_k_valid`` is the number of keys left below the
sequence length (at most ``PE_MULTS/2``).

The array accepts a command while its shadow tile is free and loads the
stationary operand, and the biases when ``tc_bias_en`` is set, into it while
the current tile streams. ``tc_loaded`` pulses once for every accepted command,
in order, when the responses to all its stationary and bias reads have
returned from the scratchpad. The command processor uses it to release a
weight half, so no read of a half is still buffered when the DMA starts to
write the next sub-stage into it.

The commands of a GEMM start on a block only after its ``wt_block_ok``
(see Weight prefetch), so no tile read meets a word of a weight half whose
write has been accepted and not yet acknowledged.

A command starts streaming when its tile is loaded, the previous command has
streamed its last row, and, for a ``tc_first`` command, ``bank_free[tc_bank]``
is high. In the cycle after that decision, the array asserts
``ac_bias_valid`` with ``ac_bias_bank`` and the command's biases (zero without
``tc_bias_en``). This is the moment the bank is taken, so biases fetched early
wait in the array until the requantizer has released the bank.

The stream keeps a row buffer of ``SMN_SPAD_RD_LAT + 5`` entries (ten) and
reserves an entry for every read it issues. A row holds its entry until two
cycles after its response, so the stream keeps a row per cycle while its
reads return within eight cycles of their handshake. A row reaches the
``ac_*`` outputs seven cycles after it leaves the buffer (issue, fan-out,
operands, products, groups of four, trees A and B, combined sum). The next
command's first row follows the current command's last row with no gap when
its tile is loaded. ``busy`` is high for every row
below ``tc_rows_valid`` that enters the array.

Array to accumulator
--------------------

The array delivers one row per cycle in stream order on ``ac_valid``, with
``ac_bank``, ``ac_row``, ``ac_first`` (copied from ``tc_first``), ``ac_end``
(the last row of a ``tc_last`` command) and ``ac_data`` (element ``p`` in bits
``[32p+31:32p]``). Rows of one bank are never revisited within eight cycles.
Rows stay in order and the pipeline after the stream never stalls. If the
stream's reads wait for their grants for longer than the buffer's lead, a
gap of idle cycles appears between rows of a started command.

The accumulator owns the bank states. A bank is free after the sweep. It is
filling from the cycle of ``ac_bias_valid``, when the biases are latched into
its context, and ``bank_free`` falls in the next cycle. It is full once the
row with ``ac_end`` has been written back, and ``bank_full`` rises. It returns
to free one cycle after ``release_valid`` names it.

``bank_full`` stays high while the bank drains, until its release. The
states of a bank are therefore free, filling (from ``ac_bias_valid``), full
(a few cycles after the ``ac_end`` row), draining (from the first drain read)
and free again one cycle after ``release_valid``.

The requantizer reads a row with ``rd_valid``, ``rd_bank`` and ``rd_row``.
``rd_data`` and ``rd_bias`` (the bank's latched biases) follow exactly two
cycles later. Every 32-bit partial sum carries an even parity bit, and a
mismatch on any read raises ``SMN_EV_PSUM_PARITY`` with the address
``{bank, row[5:0], column[7:0]}`` in ``ev_addr[14:0]``.

Requantizer contexts
--------------------

For every pass the command processor sends the requantizer a context in pass
order. The requantizer holds one context per bank.

==================  ===========================================================
field               meaning
==================  ===========================================================
``rc_bank``         bank to drain
``rc_mode``         mode of the pass
``rc_dst_addr``     output address of row 0 of the pass (a multiple of 4)
``rc_dst_pitch``    output row pitch in bytes, also the residual row pitch
``rc_rows_valid``   rows written, 1 to 64
``rc_cols_valid``   elements written per row, 1 to ``NUM_PE``
``rc_factor``       requantization factor ``M``, signed 32 bits
``rc_shift``        rounding shift
``rc_gelu``         map the result through the GELU table
``rc_gelu_load``    read the GELU table from the parameter store first
``rc_residual``     add the scaled residual
``rc_res_addr``     residual address of row 0 of the pass
``rc_res_scale``    residual scale ``R``, unsigned 8 bits
``rc_res_shift``    residual rounding shift
==================  ===========================================================

The requantizer drains a bank once its context is present and ``bank_full``
is set for it. It writes each valid row of ``rc_cols_valid`` bytes at
``rc_dst_addr + row * rc_dst_pitch``, as one 64-byte window starting at the
8-byte boundary below. It then pulses ``release_valid`` for the bank and,
in the cycle after the ``rqw_wack`` of the pass's last write, ``pass_done``.
A double-bit error found by the read-modify-write of the last row is
therefore taken by the error manager before the pass completes. A pass that
received a residual row with ``rqr_rsp_poison``, or that uses a GELU table
read with it, never reports ``pass_done`` and keeps its bank's context until
the abort that the scratchpad's event causes. The requantizer has at most
eight writes waiting for their acknowledgements. Its ``idle`` stays low
while a write waits for its acknowledgement or a residual or table read
waits for its data, also during an abort.
``sat_inc`` counts the elements written this cycle whose sum or result
saturated. Only rows below ``rc_rows_valid`` are read, so a drain takes
two cycles per valid row while its scratchpad requests are granted without
waiting. ``rc_ready`` stays low for a bank until the previous
pass of that bank has reported ``pass_done``. A context with ``rc_gelu_load``
waits until no row is in the lanes and then reads the table, about 40 cycles
without waits, before its first row. While ``abort`` is high no scratchpad
request is issued. Reads accepted before the abort still return, and their
data is dropped.

Row-step commands
-----------------

The command processor starts a SOFTMAX step on the softmax unit and a
LAYERNORM step on the layer-norm unit. Fields are held while ``*_valid`` is
high and taken on ``*_valid && *_ready``. Each unit takes one step at a time
and pulses ``*_done`` once for every step, after the write acknowledgement of
the step's last write. While ``abort`` is high a unit takes no step, issues no
scratchpad request, discards the step it holds and gives no ``*_done`` for it.
Its reads accepted before the abort still return, and their data is
dropped. ``idle`` is high when the unit holds no step, no accepted read waits
for its data and no accepted write waits for its acknowledgement.

The softmax and layer-norm units raise no events of their own. The
scratchpad reports a double-bit error on their reads and on the read half of
their sub-word writes with their unit and the word's address, as for every
requester. A unit that receives a response with ``*_rsp_poison`` set never
reports that step done, so the step cannot complete ahead of its fault, and
the abort that follows discards it.

==================  ===========================================================
softmax field       meaning
==================  ===========================================================
``sx_src_addr``     ``S`` address of row 0 of the step, a multiple of 32
``sx_dst_addr``     ``P`` address of row 0 of the step, a multiple of 32
``sx_src_pitch``    ``S`` row pitch in bytes, a multiple of 32
``sx_dst_pitch``    ``P`` row pitch in bytes, a multiple of 32
``sx_rows``         rows of the step, 1 to 512
``sx_keys``         keys per row, the sequence length ``L``, 8 to 512
==================  ===========================================================

The softmax unit also takes the job's token mask (``job_mask``, 512 bits, bit
``j`` for key ``j``), which is stable while a job is active. It reads the
exponential table from the parameter store at the start of each step.

==================  ===========================================================
layer-norm field    meaning
==================  ===========================================================
``ln_src_addr``     source address of row 0 of the step, a multiple of 32
``ln_dst_addr``     destination address of row 0, a multiple of 32
``ln_src_pitch``    source row pitch in bytes, a multiple of 32
``ln_dst_pitch``    destination row pitch in bytes, a multiple of 32
``ln_rows``         rows of the step, 1 to 512
``ln_hidden``       elements per row ``H``, 64 to 1,024 in steps of 64
``ln_gamma``        parameter-store offset of gamma, a multiple of 32
``ln_beta``         parameter-store offset of beta, a multiple of 32
``ln_shift``        rounding shift of the output
==================  ===========================================================

The layer-norm unit reads gamma and beta into its own buffer at the start of
each step, through its scratchpad port (one 64-bit word per parameter-store
request).

DMA commands
------------

Every command port takes a command on ``*_valid && *_ready`` and completes
the commands of one port in order. ``ld`` and ``st`` each queue up to four
commands, and ``ld_ready`` and ``st_ready`` are high while that queue has
room, so a command never waits for the one before it to complete and the
bursts of consecutive commands issue back to back. A port also holds its
ready low while 63 of its commands have been taken and not yet completed.

``ld`` and ``st`` move a 2-D region: ``ld_rows`` rows of ``ld_row_bytes``
bytes, with row ``r`` at ``ld_mem_addr + r * ld_mem_stride`` in memory and
``ld_spad_addr + r * ld_spad_stride`` in the scratchpad. Addresses, row bytes
and strides are multiples of 32. ``ld_done`` pulses after the scratchpad has
acknowledged the last write of the command (see Write acknowledgements).
``st_done`` pulses when the last write response has returned. Both are held back while a DMA event is pending, so
the fault of a transfer's own response reaches the error manager before its
completion can let END retire the job.

``st_read_done`` pulses once per STORE, in order, in the cycle in which the
command's last beat returns from the scratchpad. The STORE reads nothing more
from its scratchpad range after that pulse, so a later step may overwrite the
range while the write responses are still outstanding. ``st_read_done``
always comes before the command's ``st_done`` and is not held back by events.

``wt`` loads ``wt_blocks`` weight blocks that lie back to back in memory from
``wt_mem_addr``, each a 32-byte header and ``wt_payload_bytes`` of payload.
The payload of block ``b`` goes to ``wt_spad_addr + b * wt_payload_bytes`` and
the header is not stored. The header of block ``b`` must carry the tag
``{wt_tag, wt_first_block + b}``, so blocks keep their index within the GEMM
across sub-stages. ``wt_block_ok`` pulses once per block, in order, after its
length, tag and CRC have matched and ``dmaw_wack`` has acknowledged the
write of its last beat. The check alone is not enough, because the last
beats of a block may still wait in the ``dmaw`` buffer when its CRC passes,
and a tile read on ``tld`` could then be granted ahead of them and read the
previous sub-stage's words, whose check bits are valid. A block that fails
gets no pulse. It raises its event as soon as its check has finished and it
has landed, that is once the write of its last beat has been accepted. The
event waits neither for the block's own acknowledgements nor for those of
passing blocks ahead of it, so a slow scratchpad does not delay the fault.

``wt_done`` pulses two cycles after ``dmaw_wack`` has acknowledged the last
write of the load, whether or not its blocks passed, or later while an event
of one of its blocks waits behind an earlier weight check event. Nothing that
waits for the done can therefore meet a buffered write of the load.

``dq`` (descriptor and mask) and ``pf`` (program) fetch up to eight beats that
do not cross a 4 KiB boundary and return them in order on ``*_rsp_*``, with
``*_rsp_last`` on the final beat and ``*_rsp_err`` on a beat that came back with
an error response. Every requested beat is returned, also during an abort.
When a fetch times out, its missing beats are returned at once with
``*_rsp_err`` set, so a requester can always count its beats.

``rec`` writes one 32-byte completion record. It is never gated by the write
gate, and ``rec_done`` pulses with its write response, with ``rec_err`` set
for an error response. A record that times out is completed in the cycle
after it is orphaned, with ``rec_err`` and ``rec_timeout`` set, because its
response may never come. The command queue raises no ``RECORD_ERR`` for it,
since the DMA's time-out event is already its fault.

One read address is issued per cycle at most. The bursts of ``dq``, ``pf``
and ``ld`` take turns in round robin, and a weight burst is issued only in a
cycle in which none of these three has a burst waiting. A LOAD that arrives
while a weight prefetch streams therefore takes each read slot that frees
until its last burst is issued, ahead of every weight burst not yet issued,
and the prefetch resumes after it. Weight bursts already issued still return
their data in the meantime. On the write side the completion record goes
ahead of store bursts.

The DMA's events come from five sources, each holding one event: read error
responses, read time-outs, the weight checks, write error responses and
write time-outs. A queue of four events lies between the sources and
``ev_valid``. A source whose event is still held stops the work that would
find its next one. A second read error response holds the read data
channel, a second write error response holds ``bready``, the weight check
holds its next failing verdict and a time-out waits to orphan its
transaction. Time-outs are therefore taken late only while more than four
DMA events wait for the error manager.

While ``abort`` is high the DMA takes no new command on ``ld``, ``st``, ``wt``
and ``pf``, issues no new read address, drops the data of outstanding reads,
drops queued commands and write bursts whose address has not been issued,
completes the data of write bursts whose address has been issued and
collects their responses. The scratchpad reads of a STORE that were
accepted before the abort still return, and their data is dropped. No
``ld_done``, ``st_read_done`` or ``st_done`` is given for a dropped command.
``idle`` is high when no command is pending, no event is held, every
scratchpad write has been acknowledged, every scratchpad read has returned
and no transaction is outstanding, orphaned transactions excepted.

Job control
-----------

The command queue pulses ``job_start`` with the descriptor fields once a
descriptor and its mask have been fetched and checked, and holds
``job_active`` from the start of the descriptor fetch until ``retire_done``.
It decides a new fetch only while ``engine_halted`` and ``engine_resetting``
are low, and ``job_active`` rises in the cycle after that decision.
The command processor sets its checkpoint to instruction 0 at ``job_start``
and at no other time. It pulses ``job_end`` when END has completed. The error
manager pulses ``job_restart`` after a drain that ends in a retry, in the
cycle in which ``engine_abort`` falls. The command queue then fetches the
descriptor of the same slot again if the job had not started, and the
command processor restarts at its checkpoint if it had. A drain whose abort
falls without ``job_restart`` ended in a retirement, so the command processor
drops the job and ignores a later restart, which belongs to the next job's
descriptor fetch.

The command queue takes ``engine_abort``. While it is high the queue issues
no new fetch request, receives the beats of a request already made, checks
no descriptor or mask and never pulses ``job_start``. It then waits for
``job_restart`` or ``retire_valid``. A request that the DMA has not accepted
is withdrawn, and the beats of an accepted one are received. ``job_start`` is
never high in a cycle in which ``engine_abort`` is high. An abort that rises
in the cycle after ``job_start`` belongs to the started job, and the command
processor then runs that job again only after ``job_restart``.

The error manager alone decides how a job retires. It pulses
``retire_valid`` with the status, the number of attempts, whether a
completion record is written (``retire_record``) and the first fault of the
job. The command queue writes the record when asked, advances the ring head
and pulses ``retire_done``. A record that ``rec_ready`` holds back while
``engine_resetting`` is high is withdrawn, and the job then retires with
``ENGINE_RESET`` on ``retire_done_status``.

The command queue raises ``ring_advance`` in the cycle in which the head
advances and gives the head's next value on ``ring_head_next``. If the tail,
after a ``RING_TAIL`` write in that cycle, is on the retiring slot, the
register file moves it to ``ring_head_next`` at the same edge. The register
file raises ``ring_reset`` in the cycle of a ``RING_SIZE`` write, so the head
clears at the edge that takes the new size.
