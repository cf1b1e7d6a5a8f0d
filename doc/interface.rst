Interface specification
=======================

Galliard-SCL is a polar codec subsystem for the 5G NR control channels. It
decodes downlink control information (DCI) with a CRC-aided list decoder,
blind-searches a control region over a list of candidates, and encodes uplink
control information (UCI). Software programs it through 32-bit AXI4-Lite
registers and hands it jobs through four submission rings of 64-byte
descriptors in system memory. A 128-bit AXI4 manager port reads descriptors,
channel LLRs and payloads, and writes hit records, codewords and 16-byte
completion records into a completion ring. One level interrupt reports
completions and fatal errors.

The block has one clock and one reset. Inside it, ``gal_host`` fetches and
checks descriptors and writes completions, ``gal_dma`` is the AXI4 manager,
the decoder engine (``gal_srch`` and the list engines behind it) runs DECODE
and SEARCH jobs, and the encoder (``gal_enc``) runs ENCODE jobs beside it.
The shipped build has two identical list engines, which share one front end
and decode two hypotheses at a time. The build ``engine1`` has one. The
build ``basestation`` of the same RTL also decodes polar-coded uplink control
information (UCI_DECODE jobs) at decoder N up to 1,024. The shipped build is
the handset build. It has no uplink decoding and treats UCI_DECODE as a
malformed opcode, and in every other respect this chapter holds for both
builds alike. In this chapter an engine is the decoder or the encoder, and a
list engine is one of the decoder's list decoders. The decoder arithmetic is
defined in the decoder algorithm chapter of this documentation.

All multi-byte fields in memory and in registers are little-endian. Bit 0 of
a byte is its least significant bit.

Ports
-----

The ports of ``gal_top`` are listed below. Directions are seen from the
block.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 600 MHz target
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``irq``
     - out
     - 1
     - Level interrupt, active high
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - Register write address handshake
   * - ``s_axil_awaddr``
     - in
     - 12
     - Register write byte address
   * - ``s_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - Register write data handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - Register write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - Byte lane enables of the write
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - Write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - Register read address handshake
   * - ``s_axil_araddr``
     - in
     - 12
     - Register read byte address
   * - ``s_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - Read data handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - Read data
   * - ``s_axil_rresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``m_axi_aw*``
     - out
     - 
     - Write address: ``awid`` [3:0], ``awaddr`` [39:0], ``awlen`` [7:0],
       ``awsize`` [2:0], ``awburst`` [1:0], ``awcache`` [3:0], ``awprot``
       [2:0], ``awvalid``, and ``awready`` (in)
   * - ``m_axi_w*``
     - out
     - 
     - Write data: ``wdata`` [127:0], ``wstrb`` [15:0], ``wlast``,
       ``wvalid``, and ``wready`` (in)
   * - ``m_axi_b*``
     - in
     - 
     - Write response: ``bid`` [3:0], ``bresp`` [1:0], ``bvalid``, and
       ``bready`` (out)
   * - ``m_axi_ar*``
     - out
     - 
     - Read address: ``arid`` [3:0], ``araddr`` [39:0], ``arlen`` [7:0],
       ``arsize`` [2:0], ``arburst`` [1:0], ``arcache`` [3:0], ``arprot``
       [2:0], ``arvalid``, and ``arready`` (in)
   * - ``m_axi_r*``
     - in
     - 
     - Read data: ``rid`` [3:0], ``rdata`` [127:0], ``rresp`` [1:0],
       ``rlast``, ``rvalid``, and ``rready`` (out)

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer. The block leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises. While ``rst_n`` is low and until that edge, every
valid and ready output of both AXI ports is low and ``irq`` is low. The
ready outputs of the AXI4-Lite port rise one cycle after the block leaves
reset.

A reset returns every register to its reset value, disables every ring and
discards every fetched, held, running and completing job. No descriptor
read, hit, result, codeword or completion of a job from before the reset is
issued after it. AXI4 transactions that were outstanding when reset was
asserted are abandoned and their responses would be misread. The
interconnect and the memory behind the manager port must be reset together
with the block. The same holds for an AXI4-Lite transfer in progress at
reset.

Registers
---------

The registers are 32 bits wide and word aligned. The port handles one read
and one write at a time, and reads and writes proceed independently. A write
updates only the byte lanes whose ``wstrb`` bit is set, and a
write-one-to-clear bit is cleared only when its byte lane is enabled.
``awprot`` and ``arprot`` are ignored. An access to an offset that is not in
the table, including one whose low two address bits are not zero, answers
SLVERR. A read of it returns 0 and a write of it changes nothing. A write to
a read-only register answers OKAY and changes nothing. Reads have no side
effects. Fields not listed read as 0 and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 12 16 10 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4741_4C53
     - Block identifier
   * - 0x004
     - BUILD
     - RO
     - 0x0002_48A9
     - [3:0] decoder log2 of N max (9), [7:4] encoder log2 of N max (10),
       [11:8] L max (8), [15:12] ring count (4), [19:16] list engine count
       (2), [20] UCI_DEC, uplink decoding present (0)
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] RUN, dispatch enable
   * - 0x00C
     - STATUS
     - RO, [0] W1C
     - 0x0000_0008
     - [0] FATAL, [1] DEC_BUSY, [2] ENC_BUSY, [3] IDLE
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] CPL, [1] FATAL
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - [0] CPL, [1] FATAL
   * - 0x018
     - COAL_COUNT
     - RW
     - 1
     - [15:0] pending-count threshold
   * - 0x01C
     - COAL_TIMER
     - RW
     - 0
     - [31:0] timer threshold in cycles, 0 disables the timer
   * - 0x020
     - CPL_BASE_LO
     - RW
     - 0
     - [31:4] completion ring base address bits 31:4
   * - 0x024
     - CPL_BASE_HI
     - RW
     - 0
     - [7:0] completion ring base address bits 39:32
   * - 0x028
     - CPL_SIZE
     - RW
     - 1
     - [3:0] log2 of the completion ring entry count, 1 to 12
   * - 0x02C
     - CPL_HEAD
     - RW
     - 0
     - [15:0] consumer index, written by software
   * - 0x030
     - CPL_TAIL
     - RO
     - 0
     - [15:0] producer index
   * - 0x034
     - JOBS_DONE
     - RO
     - 0
     - [31:0] completion records written since reset, modulo 2\ :sup:`32`
   * - 0x100 + 0x20 r
     - RING_BASE_LO(r)
     - RW
     - 0
     - [31:6] base address bits 31:6 of submission ring r
   * - 0x104 + 0x20 r
     - RING_BASE_HI(r)
     - RW
     - 0
     - [7:0] base address bits 39:32
   * - 0x108 + 0x20 r
     - RING_SIZE(r)
     - RW
     - 1
     - [3:0] log2 of the entry count, 1 to 12
   * - 0x10C + 0x20 r
     - RING_HEAD(r)
     - RO
     - 0
     - [15:0] index of the next descriptor to fetch
   * - 0x110 + 0x20 r
     - RING_TAIL(r)
     - RW
     - 0
     - [15:0] producer index, written by software
   * - 0x114 + 0x20 r
     - RING_CTRL(r)
     - RW
     - 0
     - [0] ENABLE, [1] ABORT
   * - 0x118 + 0x20 r
     - RING_STATUS(r)
     - RO
     - 0
     - [0] ACTIVE, [1] ABORTING

The ring registers repeat for r = 0 to 3 and occupy 0x100 to 0x17B.
Offset 0x11C + 0x20 r is unmapped.

Field details
~~~~~~~~~~~~~

BUILD
   The fields give the sizes of the build, and the table gives the shipped
   build. The build ``engine1`` has one list engine and reads 0x0001_48A9.
   The build ``basestation`` has a decoder N max of 1,024, two list engines
   and uplink decoding, and reads 0x0012_48AA. UCI_DEC is 1 exactly when the
   build accepts UCI_DECODE descriptors.

CTRL.RUN
   While RUN is 0 no held job is handed to an engine. Descriptor fetch,
   checking and the completions of jobs that need no engine carry on.

STATUS.FATAL
   Set when a completion record write receives an error response. Writing 1
   clears it, after which the failed record is written again to the same
   completion ring entry. While FATAL is 1 no job is handed to an engine.

STATUS.DEC_BUSY and STATUS.ENC_BUSY
   1 while at least one job has been handed to the decoder (or encoder) and
   its done has not yet been returned.

STATUS.IDLE
   1 when no descriptor read is in flight, no ring holds a fetched
   descriptor, no job is at an engine, no completion is queued or being
   written, and no ring is aborting. IDLE does not look at the ring indices,
   so it can read 1 for a few cycles after a TAIL write before the fetch
   starts.

IRQ_STATUS
   CPL is set at every clock edge at which the coalescing condition held in
   the preceding cycle. FATAL is set together with STATUS.FATAL. Writing 1
   clears a bit, but a set in the same cycle wins, so CPL stays 1 while the
   condition holds. ``irq`` is registered and equals the OR over
   IRQ_STATUS AND IRQ_ENABLE of the preceding cycle.

COAL_COUNT and COAL_TIMER
   See interrupt coalescing below. A COAL_COUNT of 0 acts as 1.

CPL_BASE_LO, CPL_BASE_HI and CPL_SIZE
   These can only be written while STATUS.IDLE is 1. A write at another time,
   or a CPL_SIZE value outside 1 to 12, answers SLVERR and changes nothing. A
   successful CPL_SIZE write sets CPL_HEAD and CPL_TAIL to 0 and the phase to
   1. Bits 3:0 of CPL_BASE_LO read 0.

CPL_HEAD and RING_TAIL(r)
   Only the low CPL_SIZE (or RING_SIZE) bits are stored. Higher bits are
   dropped on the write and read 0.

RING_BASE_LO(r), RING_BASE_HI(r) and RING_SIZE(r)
   These can only be written while ring r has ENABLE, ACTIVE and ABORTING
   all 0. A write at another time, or a RING_SIZE value outside 1 to 12,
   answers SLVERR and changes nothing. A successful RING_SIZE write sets
   RING_HEAD and RING_TAIL of that ring to 0. Bits 5:0 of RING_BASE_LO read
   0.

RING_CTRL(r).ENABLE
   Allows descriptor fetch from ring r. Clearing it stops further fetches.
   A read already in flight completes and its descriptor is held and
   dispatched as usual.

RING_CTRL(r).ABORT
   Writing 1 requests an abort of ring r. Writing 0 has no effect. The bit
   reads 1 while the abort is in progress and reads the same as
   RING_STATUS(r).ABORTING.

RING_STATUS(r).ACTIVE
   1 while a descriptor read of ring r is in flight, ring r holds a fetched
   descriptor, a job of ring r is at an engine, or a completion of ring r is
   queued or being written.

Submission rings
----------------

Ring r holds 2\ :sup:`RING_SIZE(r)` descriptors of 64 bytes. Entry i is at
byte address RING_BASE + 64 i, where RING_BASE is the 40-bit address formed
by RING_BASE_HI and RING_BASE_LO. Indices count modulo 2\ :sup:`RING_SIZE`.
The ring is empty when RING_HEAD equals RING_TAIL. Software writes
descriptors at RING_TAIL and then advances RING_TAIL. It keeps one entry
free, and a full ring has (RING_TAIL + 1) mod 2\ :sup:`RING_SIZE` equal to
RING_HEAD.

The block fetches one descriptor at a time. In each cycle in which no
descriptor is being read or checked, it picks the lowest-numbered ring that is
enabled, not aborting, not empty and not holding a descriptor, and reads the
descriptor at RING_HEAD as one 64-byte read. A descriptor read is in flight
from the cycle its fetch is chosen, and its read address can reach the AXI4
read channel some cycles later, also after an abort of the ring has taken
effect. RING_HEAD advances by one at the fourth clock edge after the one at
which the last beat of that read is accepted on the read channel, or as late
as the sixteenth while the read buffer also serves other read streams.
Software can reuse an entry as soon as RING_HEAD has passed it. The
descriptor is then checked and placed in the ring's holding slot. Each ring
has one holding slot.

A descriptor whose read returned an error response on any beat completes with
STATUS_DESC_FETCH. A malformed descriptor completes with STATUS_BAD_DESC.
Neither runs. Their completions are queued without waiting for RUN.

RING_TAIL is compared with RING_HEAD only when a fetch is chosen. A TAIL
write while a descriptor of the ring is being read leaves that read and its
descriptor unaffected, and the new TAIL is used for the next fetch. Software
must never move RING_TAIL back over a descriptor. If it does, the descriptor
being read still runs and RING_HEAD still advances by one, after which the
ring holds (RING_TAIL - RING_HEAD) mod 2\ :sup:`RING_SIZE` descriptors by
that arithmetic.

Dispatch and priority
---------------------

The decoder engine runs DECODE, SEARCH and UCI_DECODE jobs and the encoder
runs ENCODE jobs. While CTRL.RUN is 1 and STATUS.FATAL is 0, each engine is
given the held job of the lowest-numbered ring whose held job is for that
engine and whose ring is not aborting. Ring 0 has the highest priority, and
a lower-priority ring can wait without bound while higher rings keep the
engine busy. When two rings hold jobs for the same engine in one cycle, the
lower-numbered ring is dispatched and the other waits. A held job for a busy
engine holds back only its own ring, so an ENCODE job never waits behind
decoder work. Both engines can be given a job in the same cycle.

The jobs of one ring start in ring order. A job is chosen for an engine when
that engine's job port is free and fewer than two of its jobs are
outstanding, and it is then offered on the port until the engine accepts
it. Because the choice is made at that moment, a job of a higher-priority
ring that is fetched while another job is being offered starts after the
offered one. The decoder prepares a second job while the first decodes.

Decoder jobs
------------

The decoder works in hypotheses, one decode each. A DECODE job is one
hypothesis. A SEARCH job has a hypothesis for each payload size of each
candidate, in candidate order and with the size in a_len first. A
UCI_DECODE job has a hypothesis for each of its segments, segment 0 first. A
candidate entry that repeats an earlier entry, a second size equal to the
first and a size whose A + 24 exceeds the candidate's E are not decoded.

Each hypothesis is decoded on one list engine, chosen by the rule of the
Decoder algorithm chapter (section Hypothesis hand-off), and which list
engine that is does not show at the ports. The decodes of a job can end in
any order. The decoder commits their verdicts in hypothesis order, so a hit
record is written only once every earlier hypothesis of its job has its
verdict. At either engine count software sees the following:

* Hit records are written in candidate order. The choice between two
  passing sizes and the rule for nested duplicates are those of
  `Hit record`_.
* Every decoder job gets exactly one completion, and its hit_count is the
  number of hit records that the job wrote.
* Decoder jobs complete in the order in which they were dispatched.
* No job writes a hit record of an earlier job.

A job that runs to its end writes the same hit records and gets the same
completion, apart from its cycles, in the shipped build and in the build
``engine1``. The time at which each hit record is written and the cycles of
a decoder job depend on which list engine runs each hypothesis and on how
long the decodes take, so software can rely only on the order above.

A decoder job stops on an abort of its ring or on an error response to a
read or write of the job, and its decodes on every list engine are then
stopped. From the cycle in which the decoder takes the stop, no verdict of
the job is committed. A hit whose verdict has arrived and waits for that of
an earlier hypothesis is therefore never written, and a candidate with two
sizes reports no hit unless both were committed and its hit write issued
before the stop. The hit
records of a stopped job are a prefix, in candidate order, of those it would
have written had it run to its end. A hit record write that the decoder
issued before the stop can still appear on the AXI4 write channel after it,
for example while ``awready`` is low. The job's completion comes some time
after the stop, once the list engines have let go of the job as the Decoder
algorithm chapter (section Hypothesis hand-off) describes.

Uplink decode jobs
~~~~~~~~~~~~~~~~~~

A UCI_DECODE job decodes the C segments of polar-coded uplink control
information (TS 38.212 "Multiplexing and channel coding", section 6.3.1).
Its segments, their codes and their LLRs are those that the `ENCODE validity
rule`_ and the UCI_DECODE LLR buffer of `Memory layouts`_ define. When C is
2, the two segments can decode at once, one on each list engine, and their
verdicts can arrive in either order. They are committed in segment order like
the hypotheses of any other job. Once every segment's verdict is committed,
the job writes its `UCI_DECODE result`_ if every segment passed its CRC, and
writes nothing otherwise. A segment that fails does not cut the other one
short, and the job completes after the later of the verdicts. hit_count is 1
when the job issued its result write and 0 otherwise, and a job that runs to
its end completes with STATUS_OK either way.

A UCI_DECODE stops on an abort or an error response as a DECODE does. A stop
taken before the result write is issued leaves the result unwritten, also
when one segment has its verdict and the other is still being gathered,
loaded or decoded. That decode is stopped, and the job's one completion,
with hit_count 0, follows once both list engines have let go of the job. A
result write issued before the stop is completed, and the job then reports
hit_count 1 with the status of the stop.

A UCI_DECODE is dispatched, ordered and completed like the other decoder
jobs. Its segments are assigned behind the last hypotheses of the decoder job
before it, and the first hypotheses of the job after it are assigned behind
its last segment, so a segment can decode on one list engine while a
hypothesis of a SEARCH before or after it decodes on the other. The job
completes after the decoder job dispatched before it and before the one
dispatched after it. It runs beside an ENCODE as any decoder job does. The
two engines share the AXI4 manager and the construction of codes, which can
delay either of them but changes neither the result of a job nor the order
of one engine's completions.

Descriptors
-----------

A descriptor is 64 bytes at a 64-byte aligned address.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bytes
     - Field
     - Use
   * - 0
     - opcode
     - 1 DECODE, 2 SEARCH, 3 ENCODE, 4 UCI_DECODE
   * - 1
     - list_log2
     - List size L = 2\ :sup:`list_log2`, 0 to 3 (DECODE, SEARCH,
       UCI_DECODE)
   * - 2
     - rnti_count
     - Number of RNTIs, 1 to 4 (DECODE, SEARCH)
   * - 3
     - reserved
     - 
   * - 4-7
     - tag
     - Copied into the completion record, any value
   * - 8-15
     - src_addr
     - DECODE LLR buffer, SEARCH CCE buffer, ENCODE payload, UCI_DECODE
       LLR buffer
   * - 16-23
     - dst_addr
     - DECODE result record, SEARCH hit buffer, ENCODE codeword,
       UCI_DECODE result record
   * - 24-31
     - cand_addr
     - SEARCH candidate list
   * - 32-33
     - e_len
     - DECODE rate-matched length E, ENCODE and UCI_DECODE rate-matched
       length E_UCI
   * - 34-35
     - a_len
     - DECODE, ENCODE and UCI_DECODE payload length A, SEARCH first payload
       size
   * - 36-37
     - size1
     - SEARCH second payload size, 0 for none
   * - 38-39
     - cce_count
     - SEARCH number of CCE blocks in the CCE buffer
   * - 40-41
     - cand_count
     - SEARCH number of candidates
   * - 42-43
     - reserved
     - 
   * - 44-47
     - threshold
     - Abandonment thresholds (DECODE, SEARCH), see below
   * - 48-55
     - rnti[0..3]
     - RNTI i in bytes 48 + 2i and 49 + 2i (DECODE, SEARCH)
   * - 56-63
     - reserved
     - 

Validity rules
~~~~~~~~~~~~~~

A descriptor is malformed, and completes with STATUS_BAD_DESC, when any of
the rules below fails. Every address is a byte address whose bits 63:40 must
be 0. Reserved bytes must be 0. A field that the opcode does not use must be
0, and an RNTI entry at or above rnti_count counts as unused.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Field
     - DECODE
     - SEARCH
     - ENCODE
     - UCI_DECODE
   * - opcode
     - 1
     - 2
     - 3
     - 4
   * - list_log2
     - 0 to 3
     - 0 to 3
     - 0
     - 0 to 3
   * - rnti_count
     - 1 to 4
     - 1 to 4
     - 0
     - 0
   * - src_addr
     - 16-byte aligned
     - 128-byte aligned
     - 16-byte aligned
     - any byte address
   * - dst_addr
     - 32-byte aligned
     - 32-byte aligned
     - 16-byte aligned
     - 16-byte aligned
   * - cand_addr
     - 0
     - 16-byte aligned
     - 0
     - 0
   * - e_len
     - A + 24 to 8,192
     - 0
     - see the ENCODE rule
     - see the ENCODE rule
   * - a_len
     - 1 to 140
     - 1 to 140
     - 12 to 1,706
     - 12 to 1,706
   * - size1
     - 0
     - 0, or 1 to 140
     - 0
     - 0
   * - cce_count
     - 0
     - 1 to 256
     - 0
     - 0
   * - cand_count
     - 0
     - 1 to 64
     - 0
     - 0
   * - threshold
     - any
     - any
     - 0
     - 0
   * - rnti[i], i < rnti_count
     - any
     - any
     - unused
     - unused
   * - rnti[i], i >= rnti_count
     - 0
     - 0
     - 0
     - 0

An opcode other than 1 to 4 makes the descriptor malformed, and so does
opcode 4 in a build whose BUILD.UCI_DEC is 0. A DECODE or SEARCH payload
shorter than 12 bits is decoded as given, without the zero padding of TS
38.212 section 7.3.1.

Abandonment threshold
~~~~~~~~~~~~~~~~~~~~~

The threshold field holds two thresholds of the metric abandonment rule of
the decoder chapter, each an unsigned fraction with 16 fraction bits. Each
decode of the job takes one of them by the rate-matching mode of its code:

.. list-table::
   :header-rows: 1

   * - Bits
     - Used by
   * - 15:0
     - codes in repetition mode (E >= N), and every code when bits 31:16 are 0
   * - 31:16
     - codes in puncturing or shortening mode (E < N), when not 0

A threshold of zero disables the rule for the codes that take it, so a field
of zero disables it for every decode. A decode ended by the rule completes
normally and reports no hit, so a DECODE job gets hit_count 0 and a SEARCH
job goes on with its next hypothesis. Software should use the default
0x55005600 (``GAL_ABANDON_DEFAULT`` in ``sw/gal_regs.h``) unless it has a
reason to trade missed detections against decode time. A larger value ends
fewer decodes. The punctured and shortened codes get a threshold of their
own because at the same value they end noise-only decodes later than codes
in repetition mode, while their error rate leaves more room (see the
decoder chapter's figures).

The candidate list of a SEARCH job is checked by the decoder after it has
read the list. A candidate whose aggregation level is not 1, 2, 4, 8 or 16,
or whose start CCE plus aggregation level exceeds cce_count, ends the job
with STATUS_BAD_DESC before any decode and before any hit is written.

ENCODE validity rule
~~~~~~~~~~~~~~~~~~~~

The rule follows the UCI segmentation and CRC attachment of TS 38.212
section 6.3.1 and uses only additions, shifts and comparisons. With A =
a_len and E = e_len:

#. The CRC length is 6 for A of 12 to 19 and 11 for A of 20 or more.
#. The number of parity-check bits nPC is 3 for A of 12 to 19 and 0
   otherwise.
#. The payload is split into two segments when A >= 1013, or when A >= 360
   and E >= 1088.
#. With two segments each segment carries (A + 1) >> 1 payload bits, the
   first segment taking a filler bit when A is odd, and E_r = E >> 1. With
   one segment it carries A bits and E_r = E.
#. K_r is the segment's payload bits plus the CRC length.

The descriptor is malformed when K_r + nPC > E_r or E_r > 8,192. For
example A = 1706 needs E of at least 1,728 and allows E up to 16,385, and A
= 12 needs E of at least 21.

A UCI_DECODE descriptor is checked by the same rule, and the segments it
defines are those that the decoder runs. With C = 2 and an odd A, the filler
bit belongs to segment 0 as in the encoder. A one-segment job has no filler
bit, whatever A is.

Memory layouts
--------------

DECODE LLR buffer
   E bytes from src_addr. Byte i holds the channel LLR of rate-matched bit
   i in its low 6 bits as a two's complement value, and bits 7:6 are
   ignored. A positive LLR favours bit 0. The buffer is read in whole
   16-byte units, and up to 15 bytes past its end are read.

CCE buffer
   cce_count blocks of 128 bytes from src_addr. Block j holds the 108 LLRs
   of CCE j in bytes 0 to 107, in the format of the LLR buffer, and bytes 108
   to 127 are ignored. A candidate with start CCE s and aggregation level AL
   has E = 108 AL, and its LLR i is byte i mod 108 of block s + i / 108
   (integer division).

Candidate list
   cand_count entries of 4 bytes from cand_addr. Byte 0 is the start CCE,
   byte 1 the aggregation level, and bytes 2 and 3 are reserved (ignored).
   Entry c is candidate c. The list is read in whole 16-byte units.

ENCODE payload
   Payload bit a\ :sub:`i` is bit i mod 8 of byte i / 8 from src_addr. Bits
   at and above A are ignored. The payload is read in whole 16-byte units.

UCI_DECODE LLR buffer
   E_UCI bytes from src_addr, which can be any byte address, one LLR a byte
   in the format of the DECODE LLR buffer. Byte i holds the LLR of the bit
   that an ENCODE job with the same A and E_UCI writes as its output bit i.
   Segment r of C therefore takes the E_r = floor(E_UCI / C) bytes from byte
   r E_r, and with C = 2 and an odd E_UCI the last byte is ignored. Each
   segment is read as a gather of its own, in whole 16-byte units from the
   unit that holds its first byte to the unit that holds its last. Up to 15
   bytes before src_addr and up to 15 bytes past a segment's last byte are
   read, and a unit that holds bytes of both segments is read twice.

ENCODE codeword
   The E_UCI output bits of TS 38.212 section 6.3.1, after rate matching,
   channel interleaving and code block concatenation, with output bit i in
   bit i mod 8 of byte i / 8 from dst_addr. With two segments the output is
   segment 0 followed by segment 1, and when E_UCI is odd the last output bit
   is 0. Byte enables are set for bytes 0 to ceil(E_UCI / 8) - 1 only, and
   bits past E_UCI in the last of these bytes are written as 0. The later
   bytes of the last beat are not written, so a buffer of ceil(E_UCI / 8)
   bytes is enough.

Hit record
~~~~~~~~~~

A SEARCH job writes one 32-byte record per hit into its hit buffer, in
candidate order whatever the order in which its decodes end, record h at
dst_addr + 32 h. The buffer must hold cand_count records. A DECODE job
writes one record at dst_addr when its decode passes the CRC, and nothing
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bytes
     - Field
     - Value
   * - 0-3
     - abs_metric
     - Absolute path metric of the hit (20 bits, upper bits 0)
   * - 4-5
     - rnti
     - The RNTI that matched
   * - 6
     - rnti_index
     - Its index in the descriptor, 0 to 3
   * - 7
     - a_len
     - Payload size A of the hit
   * - 8-9
     - cand_index
     - Candidate index, 0 for DECODE
   * - 10
     - start_cce
     - Start CCE of the candidate, 0 for DECODE
   * - 11
     - agg_level
     - Aggregation level of the candidate, 0 for DECODE
   * - 12-31
     - payload
     - Payload bit a\ :sub:`i` in bit i mod 8 of byte 12 + i / 8, bits at
       and above A are 0

A candidate reports at most one hit. When both payload sizes of a candidate
pass, the hit with the lower absolute metric is kept, ties going to the size
in a_len. The kept hit is then dropped if its start CCE, payload size and
RNTI equal those of a hit already written, and the candidate reports no hit
even when its other size passed.

UCI_DECODE result
~~~~~~~~~~~~~~~~~

A UCI_DECODE job whose segments all pass their CRC writes one record at
dst_addr, a 16-byte header followed by the payload. The record is
16 (1 + ceil(A / 128)) bytes, at most 240, and every byte of it is written.
A job with a failing segment writes nothing.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bytes
     - Field
     - Value
   * - 0-3
     - abs_metric0
     - Absolute path metric of segment 0's winner (20 bits, upper bits 0)
   * - 4-7
     - abs_metric1
     - Absolute path metric of segment 1's winner, 0 when C = 1
   * - 8-9
     - a_len
     - Payload length A
   * - 10
     - seg_count
     - Number of segments C, 1 or 2
   * - 11-15
     - reserved
     - 0
   * - from 16
     - payload
     - Payload bit a\ :sub:`i` in bit i mod 8 of byte 16 + i / 8, bits at
       and above A and the bytes after the payload 0

A segment's payload bits are its decoded bits ahead of the CRC. With C = 1
they are a\ :sub:`0` to a\ :sub:`A-1`. With C = 2 each segment carries
ceil(A / 2) bits. For an even A, segment 0 gives a\ :sub:`0` to
a\ :sub:`A/2-1` and segment 1 gives a\ :sub:`A/2` to a\ :sub:`A-1`. For an
odd A, the first bit of segment 0 is the filler bit, which is not written,
so segment 0 gives a\ :sub:`0` to a\ :sub:`(A-3)/2` and segment 1 gives
a\ :sub:`(A-1)/2` to a\ :sub:`A-1`.

Completion ring
---------------

Every descriptor that the block consumes gets exactly one 16-byte completion
record. Entry i of the completion ring is at CPL_BASE + 16 i, where CPL_BASE
is formed from CPL_BASE_HI and CPL_BASE_LO, and the ring holds
2\ :sup:`CPL_SIZE` entries. Records are written in the order in which jobs
finish, one at a time, to the entry at CPL_TAIL. CPL_TAIL advances by one,
modulo 2\ :sup:`CPL_SIZE`, at the clock edge after the one at which the
record's write response is accepted without error, because the response
passes the registered output of the AXI4 manager, and JOBS_DONE counts at
the same edge.

The ring is full when (CPL_TAIL + 1) mod 2\ :sup:`CPL_SIZE` equals
CPL_HEAD. A record is not written while the ring is full, and jobs that
finish meanwhile queue behind it. Nothing is dropped. A full ring holds
back the engines through their done handshakes. The pending count is
(CPL_TAIL - CPL_HEAD) mod 2\ :sup:`CPL_SIZE`. Software consumes records at
CPL_HEAD and then advances CPL_HEAD.

The phase bit of every record is 1 on the first pass through the ring after
reset or after a CPL_SIZE write, and it toggles each time CPL_TAIL wraps to
0. Software can therefore poll memory for a change of phase instead of
reading CPL_TAIL. To do so it clears the ring memory before it writes
CPL_SIZE, because records left from an earlier use can carry phase 1.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bytes
     - Field
     - Value
   * - 0-3
     - tag
     - The descriptor's tag, or 0 for a descriptor aborted before it was
       read
   * - 4-5
     - slot
     - Index of the descriptor in its ring
   * - 6 [1:0]
     - ring
     - Ring number
   * - 6 [6:2]
     - reserved
     - 0
   * - 6 [7]
     - phase
     - Phase bit
   * - 7
     - status
     - Completion status
   * - 8-9
     - hit_count
     - Hit records written by the job
   * - 10-11
     - reserved
     - 0
   * - 12-15
     - cycles
     - Job duration in clock cycles, modulo 2\ :sup:`32`

For a job that reached an engine, cycles counts clock edges from the edge at
which the job was first offered to the engine to the edge at which its record
entered the completion queue. That queueing is one cycle after the engine's
done was accepted, or later when another completion was queued in that
cycle. For a descriptor that never reached an engine the count starts at the
edge at which its fetch was chosen. A descriptor aborted before it was read
reports 0.

Statuses
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Meaning
   * - 0x00
     - STATUS_OK
     - The job ran to its end. A DECODE with hit_count 0 found no hit, and a
       UCI_DECODE with hit_count 0 had a segment that failed its CRC.
   * - 0x01
     - STATUS_BAD_DESC
     - Malformed descriptor or candidate list, nothing decoded
   * - 0x02
     - STATUS_DESC_FETCH
     - The descriptor read got an error response, nothing run
   * - 0x03
     - STATUS_BUS_ERR
     - A data read or write of the job got an error response
   * - 0x04
     - STATUS_ABORTED
     - The job was aborted

Abort
-----

Writing 1 to RING_CTRL(r).ABORT takes the abort of ring r in that cycle and
records the ring's RING_TAIL at that moment as the abort tail. From then on
the ring fetches nothing and dispatches nothing until the abort ends, and:

* A job of ring r at an engine is stopped as soon as the engine can drop its
  state. The engine still waits for its own issued AXI4 transactions, issues
  no further hit write, and returns done with STATUS_ABORTED. The hits of a
  stopped decoder job follow `Decoder jobs`_. A job that finished before
  the abort reached it keeps the status it finished with, and so does a job
  whose completion is already queued or being written.
* A descriptor held in the ring's holding slot completes with
  STATUS_ABORTED and its tag. A held descriptor that was found malformed or
  whose read failed keeps STATUS_BAD_DESC or STATUS_DESC_FETCH.
* A descriptor whose read is in flight is treated the same way once its read
  ends and it has been checked.
* Every further descriptor from RING_HEAD up to the abort tail completes with
  STATUS_ABORTED without being read, in ring order, with tag 0 and cycles 0.
  RING_HEAD advances over each of them as its completion is queued, which
  can be before the record is written.

hit_count of an aborted job counts the hit records that it wrote before the
abort took effect. The abort ends, and ABORT and ABORTING read 0 again, once
every one of these completions has been written. The ring then fetches again
if ENABLE is 1 and RING_TAIL has moved past the abort tail. A second ABORT
write during an abort moves the abort tail to the RING_TAIL of that moment.
Aborted descriptors complete whatever RUN is, but their records wait behind
a failed completion write like any other.

Interrupt coalescing
--------------------

The coalescing condition holds in a cycle when the pending count is at least
COAL_COUNT (1 when COAL_COUNT is 0), or when COAL_TIMER is non-zero, the
pending count is non-zero and the timer is at least COAL_TIMER. The timer is
a 32-bit counter that is 0 after any cycle in which the pending count was 0
or CPL_HEAD was written, and otherwise counts up by one per cycle,
saturating at 2\ :sup:`32` - 1. It therefore measures the age of the oldest
completion that software has neither consumed nor acknowledged with a
CPL_HEAD write.

IRQ_STATUS.CPL follows the condition one cycle later and ``irq`` one cycle
after that. A typical handler consumes records, writes CPL_HEAD and then
writes 1 to IRQ_STATUS.CPL. If the condition still holds, the bit is set
again at once.

Error handling
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Outcome
   * - Malformed descriptor
     - Completion with STATUS_BAD_DESC, nothing run
   * - Malformed SEARCH candidate list
     - Completion with STATUS_BAD_DESC, nothing decoded, no hit written
   * - Error response on a descriptor read
     - Completion with STATUS_DESC_FETCH, tag taken from the data read
   * - Error response on an LLR, candidate list or payload read
     - The job stops and completes with STATUS_BUS_ERR, hit_count counting
       the hits already written. A UCI_DECODE writes no result.
   * - Error response on a hit, result or codeword write
     - The job completes with STATUS_BUS_ERR. A hit or result write that
       was issued counts in hit_count, also when its response is the error
   * - Error response on a completion write
     - STATUS.FATAL and IRQ_STATUS.FATAL are set, no job is dispatched, the
       record and its ring entry are kept and later completions queue behind
       it. Writing 1 to STATUS.FATAL writes the record again to the same
       entry, and it counts only after a good response.
   * - AXI4-Lite access to an unmapped offset
     - SLVERR
   * - Write of an out-of-range size, or of a base or size that is in use
     - SLVERR, nothing changed

SLVERR and DECERR are treated alike. A job whose completion write fails
still gets exactly one completion, the one that is written again. A decoder
job that an abort reaches before the decoder returns its done completes with
STATUS_ABORTED, even when an error response has already stopped it.

When a read of a SEARCH job gets an error response, the job stops as
`Decoder jobs`_ describes, and no hit of the failing candidate or of a later
one is written.

AXI4 manager
------------

Every burst is INCR with 16-byte beats (``arsize`` and ``awsize`` 4),
``arcache`` and ``awcache`` 0b0011 and ``arprot`` and ``awprot`` 0. Reads
and writes of every stream are split at 256-byte boundaries, so no burst is
longer than 16 beats or crosses a 4 KB boundary. A write that crosses no
256-byte boundary is one burst. At most eight reads are in flight.
Outstanding reads carry distinct IDs, and read data of different IDs may be
returned interleaved and in any order. Read data is always accepted, because
a read is issued only when buffer space for all of its beats is reserved.
Write data follows the order of the write addresses, and write responses of
different IDs may return in any order.

Read data is held in a buffer of 16 pages of 8 beats. A read of up to 8
beats reserves one page and a longer read reserves two. Its pages stay
reserved until its last beat has left the buffer for the output queue of its
stream, which holds three beats. The ``arid`` of a read is the number of its
first page, so IDs run from 0 to 15.

The four read streams (descriptors for the host, candidate lists for the
search, payloads for the encoder, and the LLR gather) share the pages under
the following rules:

* A read is issued for a stream only if it leaves at least one free page for
  every other stream that holds none. A stream that stops taking beats
  therefore keeps only the pages it already holds, and every other stream can
  still complete its reads, one page at a time if need be.
* A read longer than 8 beats takes two pages only if the pages left free
  after it still cover the pages kept for idle streams plus one page for
  every further read that the limit of eight allows. Otherwise only its first
  8 beats are read and the rest follows as the next read. A single stream can
  thus keep eight reads in flight at any memory latency.

Streams that can issue a read in the same cycle are served in round-robin
order, and so are streams with beats ready for their clients.

Every beat and every write response is accepted, also for an aborted job. A
job's completion is written only after every data write of that job has its
write response. Descriptor reads are 64 bytes (4 beats), and the gather
reads each CCE block as one read of 7 beats. The gather of a UCI_DECODE
segment starts at the 16-byte unit that holds the segment's first LLR,
whatever its offset in that unit.

A completion record is written as one burst of one beat, and a DECODE result
or hit record as one burst of two beats, with all strobes set. The alignment
of CPL_BASE and dst_addr keeps each of these records inside one 256-byte
block. A codeword of ceil(E_UCI / 128) beats and a UCI_DECODE result record
of 1 + ceil(A / 128) beats are written from dst_addr as consecutive bursts in
address order, each of which ends at a 256-byte boundary or at the end of the
data. The byte enables of a codeword are those of the Uplink encoder chapter
(section Concatenation and output), and every strobe of a UCI_DECODE result
is set. For example, a codeword of 64 beats that starts 16 bytes past a
256-byte boundary is written as bursts of 15, 16, 16, 16 and 1 beats.

Concurrent events
-----------------

Where two requests meet on one register or resource in the same cycle, the
outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Events in one cycle
     - Outcome
   * - CPL_HEAD written while a record's write response advances CPL_TAIL
     - Both take effect. The pending count uses both new values.
   * - IRQ_STATUS.CPL written with 1 while the coalescing condition sets it
     - The bit stays 1
   * - IRQ_STATUS.FATAL written with 1 while a completion write fails
     - The bit stays 1
   * - RING_TAIL(r) written in the cycle a fetch from ring r is chosen
     - The fetch is chosen on the RING_TAIL from before the write, and the
       write counts as one made while ring r is being read
   * - RING_TAIL(r) written while ring r is being read
     - The read and its descriptor are unaffected, the new TAIL applies to
       the next fetch
   * - RING_TAIL(r) written in the cycle RING_HEAD(r) advances
     - Both take effect
   * - RING_CTRL(r).ABORT written while a job of ring r is in the completion
       queue or being written
     - That record keeps its status and is written normally. ABORT reads 1
       until it has been written.
   * - RING_CTRL(r).ABORT written in the cycle a held job of ring r is
       offered to its engine
     - The job counts as at the engine and completes with the status the
       engine returns, STATUS_ABORTED when it has not started
   * - RING_CTRL(r).ABORT written in the cycle the engine returns done for a
       job of ring r
     - The job keeps the status in its done
   * - Two rings hold jobs for one engine
     - The lower-numbered ring is dispatched
   * - Both engines return done in one cycle
     - Both are accepted. The decoder's record is queued first and the
       encoder's in the next cycle.
   * - A done and the completion of a job that needed no engine in one cycle
     - The done is queued first. Among rings, the lower-numbered ring's
       completion is queued first.
   * - RING_CTRL(r).ENABLE cleared while ring r is being read
     - The read completes and its descriptor is held and dispatched
   * - CPL_SIZE or CPL_BASE written while STATUS.IDLE is 0
     - SLVERR, nothing changed
   * - AW and W of one register write arrive in different cycles
     - Either order is accepted. The write takes effect at the clock edge at
       which its write response becomes valid.
   * - A register read and a register write in one cycle
     - A read whose address is taken at or before the edge at which the
       write takes effect returns the value from before the write
   * - The verdicts of both segments of a UCI_DECODE arrive in one cycle,
       one from each list engine
     - Both are taken and committed in segment order, and the result is
       written once, after the second commit
   * - Segment 1's verdict of a UCI_DECODE arrives while segment 0 decodes
     - It waits, and the result is written after segment 0's verdict if
       both segments pass
   * - A segment of a UCI_DECODE fails while the other decodes
     - The other decodes to its verdict. No result is written, and the job
       completes with STATUS_OK and hit_count 0 after that verdict.
   * - Abort of the ring of a UCI_DECODE, or an error response on its LLR
       reads, with one segment's verdict in and the other segment running
     - The running decode is stopped and no result is written. The job gets
       exactly one completion, STATUS_ABORTED or STATUS_BUS_ERR with
       hit_count 0, once both list engines have let go of it.
   * - Abort or bus error of a UCI_DECODE in the cycle in which its second
       verdict would be committed
     - The stop wins. The verdict is discarded and no result is written.
   * - Abort of a UCI_DECODE after its result write was issued
     - The write is completed, and the job completes with STATUS_ABORTED and
       hit_count 1
   * - A UCI_DECODE dispatched while a SEARCH still decodes
     - Its segments are assigned behind the search's hypotheses and can
       decode beside them. The search completes first.
   * - A UCI_DECODE and an ENCODE held in one cycle
     - Both are dispatched, each to its engine
