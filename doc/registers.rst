Registers
=========

Software sees Ashtabula-TL through a 4 KB APB4 register window (atl_regs). It
sets the address aperture, the session and the timeouts there, fills the
address map and the class table, sends health commands, reads event counters
and the error log, and takes one level interrupt (``irq``). The C header
``sw/atl_regs.h`` gives every offset, field, reset value and enumeration below
as one ``#define`` a line.

APB access
----------

Every register is 32 bits wide and word aligned. ``PADDR[1:0]`` and ``PPROT``
are ignored. ``PREADY``, ``PSLVERR`` and ``PRDATA`` are driven from flops, so
no access completes in its first access cycle. In that cycle the block decodes
the address, performs the write and registers the read data, and ``PREADY``
is high in the next one. A write takes effect exactly once, in the cycle
before ``PREADY``, however long the master holds the transfer. Table accesses
wait longer.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Access
     - Wait states
   * - Any register other than those below, and an unmapped offset
     - 1
   * - Read or write of ``TBL_DATA``
     - c + 2, where the ingress holds the table request for c cycles (2 or more)
   * - Write of ``DEST_CMD``
     - 1, because the previous command has always finished (see `Health
       commands`_)

For example, with an idle ingress the table request is held for two cycles,
so a ``TBL_DATA`` access sees ``PREADY`` in its fifth access cycle (four wait
states). ``PRDATA`` holds the last read value between transfers and is
meaningful only while ``PREADY`` is high on a read.

An address that is not in the map below completes with ``PSLVERR`` high. Its
write has no effect and its read returns 0. Bits outside the fields of a
register read as 0, and writes to them are ignored. A write to a read-only
register is ignored without an error, and a read of a write-only register
returns 0.

``PSTRB`` selects the bytes that a write changes in a plain register. For the
registers that start an action (``TBL_DATA``, ``DEST_CMD``, ``INT_STATUS``,
``LOG_POP`` and ``CNT_CLEAR``) a byte whose strobe is low is taken as zero.

Reset uses the edges *n* and *m* of the interface specification, section Clock
and reset. ``PREADY`` is cleared at edge *n* and can rise again only at edge
*m* + 2, so no transfer completes in between. A transfer whose ``PREADY`` is high at edge *n*
completes there, and the reset then undoes its write. A transfer that is still
selected when the reset ends is answered as a new access, and its wait states
count from the cycle before edge *m* + 2, the first in which the block decodes
it. For example, a read of ``ID`` whose access phase starts in the cycle after
edge *m* sees ``PREADY`` after edge *m* + 2, with two wait states.
Reset returns every register to the value in the tables, so software must set
up the block again after each reset, starting with a new session.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 8 20 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``ID``
     - RO
     - 0x41544C01
     - Block identifier
   * - 0x004
     - ``PARAMS``
     - RO
     - 0x04000200
     - ``NUM_TAGS`` in bits 15:0, ``NUM_DEST`` in bits 31:16
   * - 0x010
     - ``SESSION``
     - RW
     - 0
     - Session value in bits 3:0. Bit 31 (``VALID``, read-only) is set by any
       write and cleared only by reset. Link requests wait until it is set.
   * - 0x014
     - ``WINDOW_SHIFT``
     - RW
     - 30
     - Bits 5:0, log2 of the window size of the address map
   * - 0x018
     - ``APERTURE_LO``
     - RW
     - 0
     - Aperture base, bits 31:0
   * - 0x01C
     - ``APERTURE_HI``
     - RW
     - 0
     - Aperture base, bits 63:32
   * - 0x020
     - ``TIMEBASE_DIV``
     - RW
     - 1
     - Bits 15:0, cycles per timebase tick (must be at least 1)
   * - 0x024
     - ``HEALTH_THRESH``
     - RW
     - 0x402
     - ``SUSPECT`` strikes in bits 3:0, ``FAIL`` strikes in bits 11:8
   * - 0x028
     - ``DRAIN_TIMEOUT``
     - RW
     - 8400
     - Bits 15:0, drain timeout in timebase ticks. A value of 0 acts as 1.
   * - 0x02C
     - ``IDLE_CYCLES``
     - RW
     - 64
     - Bits 15:0, idle cycles before the low-power request
   * - 0x030 to 0x03C
     - ``EPOCH_TICKS0`` to ``EPOCH_TICKS3``
     - RW
     - 105
     - Bits 15:0, timebase ticks per epoch of traffic class 0 to 3
       (must be at least 1)
   * - 0x040
     - ``LOCAL_BASE_LO``
     - RW
     - 0
     - Completer base address, bits 31:0
   * - 0x044
     - ``LOCAL_BASE_HI``
     - RW
     - 0
     - Completer base address, bits 63:32
   * - 0x048
     - ``LOCAL_EPOCH_TICKS``
     - RW
     - 105
     - Bits 15:0, timebase ticks per epoch of the completer's local timeout
   * - 0x050
     - ``STATUS``
     - RO
     - 0
     - Bit 0 ``ANY_LIVE`` (a tag is PENDING or OUTSTANDING), bit 1
       ``ANY_QUARANTINED``, bit 2 ``ANY_BUSY`` (a tag is not free), bits 7:4
       ``DRAINS_BUSY`` (one bit per drain slot), bit 8 ``SESSION_VALID``
   * - 0x054
     - ``TAG_COUNT``
     - RO
     - n/a
     - Free tags in bits 9:0, quarantined tags in bits 25:16
   * - 0x060
     - ``INT_STATUS``
     - RW1C
     - 0
     - Interrupt causes, see below
   * - 0x064
     - ``INT_ENABLE``
     - RW
     - 0
     - One enable per bit of ``INT_STATUS``
   * - 0x070
     - ``TBL_INDEX``
     - RW
     - 0
     - Table entry in bits 9:0, table select in bit 16 (0 address map,
       1 class table)
   * - 0x074
     - ``TBL_DATA``
     - RW
     - n/a
     - Reads or writes the entry that ``TBL_INDEX`` selects
   * - 0x080
     - ``DEST_CMD``
     - RW
     - 0
     - Write: destination in bits 9:0, command in bits 17:16. Read: the last
       command's destination and command, bit 30 ``REFUSED``, bit 31 ``BUSY``
   * - 0x084
     - ``DEST_SEL``
     - RW
     - 0
     - Bits 9:0, destination shown by ``DEST_STATUS``
   * - 0x088
     - ``DEST_STATUS``
     - RO
     - n/a
     - State in bits 1:0, strikes in bits 7:4, bit 8 ``WALK_BUSY`` (a walk of
       this destination is pending or running)
   * - 0x0C0
     - ``LOG_STATUS``
     - RO
     - 0
     - Bits 3:0, records in the error log (0 to 8)
   * - 0x0C4
     - ``LOG_OVERFLOW``
     - RO
     - 0
     - Records dropped by the error log and the table's record queue
       (saturating)
   * - 0x0C8
     - ``LOG_INFO``
     - RO
     - 0
     - Oldest record: error code in bits 3:0, generation in bits 7:4, tag in
       bits 16:8, AXI ID in bits 31:24
   * - 0x0CC
     - ``LOG_DEST``
     - RO
     - 0
     - Oldest record: destination in bits 9:0
   * - 0x0D0
     - ``LOG_ADDR_LO``
     - RO
     - 0
     - Oldest record: message address bits 31:0
   * - 0x0D4
     - ``LOG_ADDR_HI``
     - RO
     - 0
     - Oldest record: message address bits 63:32
   * - 0x0D8
     - ``LOG_POP``
     - WO
     - n/a
     - Any write removes the oldest record
   * - 0x0F0
     - ``CNT_CLEAR``
     - WO
     - n/a
     - Any write clears every event counter and ``LOG_OVERFLOW``
   * - 0x100 to 0x14C
     - ``CNT_*``
     - RO
     - 0
     - Event counters, see below

``ANY_LIVE``, ``ANY_QUARANTINED``, ``ANY_BUSY``, ``DRAINS_BUSY``,
``TAG_COUNT`` and ``DEST_STATUS`` are read straight from the units and carry
no state of their own in the register block.

Address map and class table
---------------------------

The address map (1,024 entries) and the class table (256 entries, one per
AXI ID) sit inside the ingress unit, so we reach them through an index and a
data register. Software writes ``TBL_INDEX`` first and then reads or writes
``TBL_DATA``. The index stays as written, so a loop over the map writes
``TBL_INDEX`` once per entry. Each access to ``TBL_DATA`` takes one ingress
cycle, and the APB transfer waits until the ingress has done it (see `APB
access`_).

.. list-table::
   :header-rows: 1

   * - Table
     - ``TBL_DATA`` bits
     - Meaning
   * - Address map (select 0)
     - 9:0 ``DEST``, 10 ``VALID``
     - Destination of the window, and whether the window is mapped
   * - Class table (select 1)
     - 1:0 ``CLASS``
     - Traffic class of every request with this AXI ID

For example, to send window 5 to destination 0x2A, software writes 5 to
``TBL_INDEX`` and 0x42A to ``TBL_DATA``. Reset clears every ``VALID`` bit and
sets every AXI ID to class 0. A write stores ``DEST`` whatever its ``VALID``
bit, and a read returns the stored ``DEST`` with the ``VALID`` bit, so software
can stage a destination and set ``VALID`` later by read-modify-write. The
``DEST`` fields are not reset and read back whatever the map RAM holds until
they are written.

Health commands
---------------

A write to ``DEST_CMD`` sends one command to the health manager, and
``REFUSED`` tells whether the command did not apply. Every command finishes
within two cycles of its write, so ``BUSY`` is 1 only in the cycle in which
the write's ``PREADY`` is high and in the cycle after. An access that follows
the write never finds ``BUSY`` set and reads the ``REFUSED`` of that command,
so software can write commands back to back without polling ``BUSY``.

.. list-table::
   :header-rows: 1

   * - ``KIND``
     - Name
     - Effect
     - Refused unless
   * - 0
     - ``FORCE_FAIL``
     - Marks the destination FAILED and starts its abort walk
     - the destination is HEALTHY or SUSPECT
   * - 1
     - ``START_DRAIN``
     - Marks the destination DRAINING and sends it a drain marker
     - the destination is FAILED, its abort walk has finished and one of the
       four drain slots is free
   * - 2
     - ``CLEAR``
     - Returns the destination to HEALTHY with no strikes
     - the destination is HEALTHY or SUSPECT

A refused command changes nothing. Value 3 is not a command and is always
refused.

Destination states read in ``DEST_STATUS.STATE`` are 0 HEALTHY, 1 SUSPECT,
2 FAILED and 3 DRAINING.

Event counters
--------------

Each counter is 32 bits, counts up and stops at 0xFFFFFFFF. An event shows
in its counter two cycles after the unit's pulse. Several units can report
the same event in one cycle, and a 2-bit field (the two abort lanes, or the
completer's R and B channels) adds up to 2 a cycle, so a counter can grow by more than one a cycle. A write to
``CNT_CLEAR`` sets every counter to the events of that same cycle, so no event
is lost around a clear.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Counts
   * - 0x100
     - ``CNT_RSP_CLAIMED``
     - responses that claimed their request
   * - 0x104
     - ``CNT_RSP_LATE``
     - late responses that released a quarantined tag
   * - 0x108
     - ``CNT_RSP_STALE``
     - responses dropped for a generation or session mismatch
   * - 0x10C
     - ``CNT_RSP_DUPLICATE``
     - responses dropped because their tag was not waiting
   * - 0x110
     - ``CNT_RSP_MALFORMED``
     - responses dropped as malformed
   * - 0x114
     - ``CNT_TIMEOUT_ABORT``
     - requests aborted by timeout
   * - 0x118
     - ``CNT_DEST_ABORT``
     - requests aborted by a destination failure walk
   * - 0x11C
     - ``CNT_NOT_SENT``
     - requests completed as NOT_SENT
   * - 0x120
     - ``CNT_LOCAL_UNSUPPORTED``
     - requests completed locally as UNSUPPORTED
   * - 0x124
     - ``CNT_LOCAL_DECODE``
     - requests completed locally as DECODE
   * - 0x128
     - ``CNT_LOCAL_DEST_FAILED``
     - requests completed locally as DEST_FAILED
   * - 0x12C
     - ``CNT_LOCAL_TAGS_QUARANTINED``
     - requests completed locally as TAGS_QUARANTINED
   * - 0x130
     - ``CNT_INBOUND_DROPPED``
     - inbound requests dropped by the requester build
   * - 0x134
     - ``CNT_CPL_LOCAL_TIMEOUT``
     - completer requests that timed out locally
   * - 0x138
     - ``CNT_CPL_LATE_DROPPED``
     - late local responses dropped by the completer
   * - 0x13C
     - ``CNT_DRAIN_TIMEOUT``
     - drains that timed out
   * - 0x140
     - ``CNT_DEST_SUSPECT``
     - destinations that became SUSPECT
   * - 0x144
     - ``CNT_DEST_FAILED``
     - destinations that became FAILED
   * - 0x148
     - ``CNT_DRAIN_DONE``
     - drains that finished and returned a destination to HEALTHY
   * - 0x14C
     - ``CNT_DRAIN_DROPPED``
     - drain answers that were dropped, see below

A drain answer counts in ``CNT_DRAIN_DROPPED`` when it does not start a
release, that is when no drain in flight has its marker number, or that drain
has already timed out, or the answer comes from another node or carries
another session. A second answer to the same drain is dropped and counted as
well. An answer that arrives in the cycle its drain times out still counts as
the drain's answer and is not dropped.

Error log
---------

The table and the health manager each write a record for an error that
software should see. The table writes one for every timeout abort, and the
health manager one for every destination failure and every drain that timed
out. A health manager record has code DEST_FAILED, the destination in
``LOG_DEST`` and zero in every other field, for a failure and for a drain
that timed out. The log holds 8 records in order of arrival. When both
sources write in the same cycle, the table's record goes first. A record is
readable one cycle after its write.

Software reads ``LOG_STATUS``, then the oldest record through ``LOG_INFO``,
``LOG_DEST``, ``LOG_ADDR_LO`` and ``LOG_ADDR_HI`` in any order, and writes
``LOG_POP`` to remove it. With an empty log these registers read 0 and a pop
does nothing.

The table completes its record with the request's AXI ID and message
address, which it reads from the context RAM. The message address is the
offset inside the destination's window that the request carried, so
``LOG_DEST`` and ``LOG_ADDR`` together name the remote location that did not
answer. The response path reads the same RAM for every response header, so
the table queues up to 8 captured records and reads the context for the
oldest one in a cycle without a response header.
When both abort lanes capture in one cycle, lane 0 (reads) is queued first.
The oldest queued record waits at most LOG_WAIT_LIMIT = 16 cycles for such a
cycle. It then holds off the response path for one cycle and reads its
context, and it reaches the log in the cycle after that read. Every record
behind it gets the same limit once it is the oldest, so under a steady stream
of responses a full queue of 8 empties within 1 + 8 x 17 = 137 cycles of the
last capture. The table's records reach the log in order of capture. A health
manager record can therefore reach the log between two table records, or
ahead of a table record that was captured before it. The tag of a queued
record is not reused until its context has been read, so the record always
shows the request that timed out.

No record is lost while the log has room for it, counting the table's queued
records, which will all reach the log. Note that a health manager record
written while table records are queued takes one of those places, so the last
queued table record can then find the log full. A record is dropped and
counted in ``LOG_OVERFLOW`` only in two cases:

* it reaches the log while the log holds 8 records, or
* the table captures it while 8 records are already queued.

Both kinds of drop set ``INT_STATUS.LOG_OVERFLOW``. Note that a pop in the
same cycle as a write does not make room for it, to keep the full check
simple.

For example, take an empty log and 10 requests that time out on consecutive
cycles while responses to other destinations arrive at full rate, and
software does not pop. The first 8 timeouts are queued in the table and the
last 2 are dropped. Within 137 cycles the 8 records have moved to the log.
``LOG_STATUS`` then reads 8, the records read back oldest first with the
tag, generation, destination and address of each request, and
``LOG_OVERFLOW`` reads 2. Without the response traffic the records reach the
log at once and the last 2 find it full, with the same result.

Error codes in ``LOG_INFO.CODE`` are those of RUSER and BUSER:

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Code
     - Name
   * - 0
     - NONE
     - 7
     - WRITE_UNKNOWN
   * - 1
     - UNSUPPORTED
     - 8
     - DEST_ABORT_READ
   * - 2
     - DECODE
     - 9
     - DEST_ABORT_WRITE_UNKNOWN
   * - 3
     - DEST_FAILED
     - 10
     - REMOTE_SLVERR
   * - 4
     - TAGS_QUARANTINED
     - 11
     - REMOTE_DECERR
   * - 5
     - NOT_SENT
     - 12
     - REMOTE_TIMEOUT
   * - 6
     - READ_TIMEOUT
     -
     -

Interrupts
----------

``irq`` is high while any bit is set in both ``INT_STATUS`` and
``INT_ENABLE``. A cause sets its bit two cycles after the event (one cycle
after a log write), and writing 1 to a bit clears it. When a cause and a
clear of the same bit meet in one cycle, the bit stays set, so no event is
missed. ``LOG_NOT_EMPTY`` is the exception. It follows the log and is cleared
only by popping the last record.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``TAGS_QUARANTINED``
     - a request completed locally because every tag in use was quarantined
   * - 1
     - ``DEST_SUSPECT``
     - a destination became SUSPECT
   * - 2
     - ``DEST_FAILED``
     - a destination became FAILED
   * - 3
     - ``DRAIN_DONE``
     - a drain finished
   * - 4
     - ``DRAIN_TIMEOUT``
     - a drain timed out
   * - 5
     - ``LOG_NOT_EMPTY``
     - the error log holds a record
   * - 6
     - ``LOG_OVERFLOW``
     - a log record was dropped
   * - 7
     - ``MALFORMED``
     - a malformed response was dropped

A typical handler reads ``INT_STATUS``, drains the log while
``LOG_NOT_EMPTY`` is set, reads ``DEST_STATUS`` for a failed destination and
finally writes the other set bits back to ``INT_STATUS``.
