Dieburg-LDPC interface specification
====================================

Dieburg-LDPC is one instance of a 3GPP NR LDPC codec. Software places jobs in two descriptor rings in system memory and rings a doorbell over APB4. The instance fetches each descriptor over its 512-bit AXI4 manager port, reads the job's input from memory, writes the results back and overwrites the descriptor with a job record. Decode jobs carry rate recovery, HARQ combining, layered decoding and CRC checks. Encode jobs carry CRC attachment, segmentation, LDPC encoding, rate matching and bit interleaving.

This document is the reference for everything that can be observed at the ports. The quantities of 3GPP TS 38.212 keep their names (Z, K', K, F, N, Ncb, E, Qm, rv, k0, C, A, B).

Ports
-----

The instance has one clock and one reset. Every port is synchronous to ``clk_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - Core, APB and AXI clock, 320 MHz
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``paddr_i``, ``psel_i``, ``penable_i``, ``pwrite_i``, ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 12, 1, 1, 1, 32, 4, 3
     - APB4 subordinate request, 4 KB window
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - 1, 32, 1
     - APB4 subordinate response
   * - ``m_axi_aw*``
     - out/in
     - id 4, addr 32, len 8, size 3, burst 2
     - AXI4 write address channel, with ``m_axi_awvalid_o`` and ``m_axi_awready_i``
   * - ``m_axi_w*``
     - out/in
     - data 512, strb 64, last 1
     - AXI4 write data channel
   * - ``m_axi_b*``
     - in/out
     - id 4, resp 2
     - AXI4 write response channel, ``m_axi_bready_o``
   * - ``m_axi_ar*``
     - out/in
     - id 4, addr 32, len 8, size 3, burst 2
     - AXI4 read address channel
   * - ``m_axi_r*``
     - in/out
     - id 4, data 512, resp 2, last 1
     - AXI4 read data channel, ``m_axi_rready_o``
   * - ``irq_hi_o``, ``irq_lo_o``, ``irq_err_o``
     - out
     - 1 each
     - Level interrupts: high-ring completion, normal-ring completion, error

The AXI4 signals not listed (lock, cache, prot, qos, region, user) are not present and are tied off by the integration: cache 4'b0011, prot 3'b000.

AXI4 manager behaviour
~~~~~~~~~~~~~~~~~~~~~~

Every burst is INCR with a beat size of 64 bytes (``axsize`` = 6), one to eight beats long, and never crosses a 512-byte boundary. Burst addresses are 64-byte aligned, and partial beats are written with WSTRB. A byte that the instance does not own is never written, so every WSTRB bit outside the job's output areas is zero.

The manager uses one AXI ID per client, listed below. Beats of one ID are expected in order as AXI4 requires, and responses of different IDs may arrive in any order. ``m_axi_rready_o`` and ``m_axi_bready_o`` are high from the second cycle after the logic leaves reset, because every read burst has its buffer reserved before its AR is issued. W beats follow the order of AW, and AW is issued only when the whole burst is buffered, so WVALID stays high from the first to the last beat of a burst unless WREADY stalls it.

.. list-table::
   :header-rows: 1

   * - ARID
     - Read client
     - AWID
     - Write client
   * - 0
     - descriptor fetch
     - 0
     - job record
   * - 1, 2
     - LLR read, normal and high ring
     - 1, 2
     - HARQ write-back, normal and high ring
   * - 3, 4
     - HARQ read, normal and high ring
     - 3, 4
     - output and code-block records, normal and high ring
   * - 5, 6
     - encoder read, normal and high ring
     - 5, 6
     - encoder write, normal and high ring

At most 32 read bursts are outstanding, and normal-ring clients hold at most 28 of them. One burst is always kept for high-ring descriptor fetches, which a normal-ring descriptor fetch never takes. The encoder read client of each ring holds at most four bursts, and the other clients of the normal ring leave it four of the 28, so an encode always keeps its four bursts while a decode of the same ring reads beside it. The AR and AW arbiters serve high-ring clients first and rotate among the rest.

Reset
~~~~~

Reset is asserted asynchronously by ``rst_ni`` and released through a two-flop synchronizer, so the logic leaves reset on the second rising edge of ``clk_i`` after ``rst_ni`` rises. While ``rst_ni`` is low and until the logic leaves reset, ``pready_o``, ``m_axi_rready_o``, ``m_axi_bready_o``, ``m_axi_awvalid_o``, ``m_axi_wvalid_o`` and ``m_axi_arvalid_o`` are low and the interrupt outputs are low. An APB transfer that is in its access phase during this time is held with ``pready_o`` low and completes normally after the logic leaves reset. A transfer that starts in the first cycle after that completes normally.

Reset discards every job, every pending doorbell and abort, and the error log. All registers return to their reset values. The rings are empty after reset and their indices are zero, so software must program the rings again. The contents of the internal RAMs are not reset, and no result depends on them.

The instance has one clock domain, so there is no partial reset. Transactions outstanding on the AXI port are abandoned, so the interconnect port of the instance must be reset together with it. A response that arrives after reset for a transaction issued before it is not expected and its handling is undefined.

Registers
---------

All registers are 32 bits wide, at word-aligned offsets in a 4 KB APB window. ``pstrb_i`` must be 4'hF on a write, and a write with any other strobe value is ignored and answered with PSLVERR. ``pprot_i`` is ignored. The subordinate inserts at most one wait state. Reserved bits read as zero and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x444C_5043
     - Identification, "DLPC"
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0001
     - Major version in bits 31:16, minor in 15:0
   * - 0x008
     - ``CONFIG``
     - RO
     - 0x0120_0180
     - Lanes in bits 15:0 (384), read bursts in bits 23:16 (32), bit 24 set when the encoder is present (1)
   * - 0x020
     - ``OMS_OFFSET_BG1``
     - RW
     - 2
     - Offset-min-sum offset for base graph 1, bits 3:0
   * - 0x024
     - ``OMS_OFFSET_BG2``
     - RW
     - 2
     - Offset-min-sum offset for base graph 2, bits 3:0
   * - 0x028
     - ``MEM_LATENCY``
     - RW
     - 200
     - Longest memory round trip in cycles that the budget guarantee assumes, bits 15:0
   * - 0x02C
     - ``CPI_BG1``
     - RO
     - table
     - Decoder cycles per iteration for base graph 1, bits 15:0
   * - 0x030
     - ``CPI_BG2``
     - RO
     - table
     - Decoder cycles per iteration for base graph 2, bits 15:0
   * - 0x034
     - ``PACK_CTRL``
     - RW
     - 1
     - Bit 0 ``PACK_EN``, packed decode of small normal-ring jobs (see Packed decode)
   * - 0x040
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bit 0 high-ring completion, bit 1 normal-ring completion, bit 2 error
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Enables for the three status bits
   * - 0x048
     - ``ERR_STATUS``
     - RO, W1C
     - 0
     - Entries in the error log in bits 4:0, overflow in bit 8 (write 1 to clear)
   * - 0x04C
     - ``ERR_HEAD0``
     - RO
     - 0
     - Oldest error entry, see below
   * - 0x050
     - ``ERR_HEAD1``
     - RO
     - 0
     - Address of the oldest error entry
   * - 0x054
     - ``ERR_POP``
     - WO
     - n/a
     - Any write removes the oldest error entry
   * - 0x100
     - ``Q_HI_BASE``
     - RW
     - 0
     - High ring base address, bits 31:6 (bits 5:0 read as zero)
   * - 0x104
     - ``Q_HI_SIZE``
     - RW
     - 0
     - High ring entry count, 0 to 1024, bits 10:0
   * - 0x108
     - ``Q_HI_DB``
     - WO
     - n/a
     - Doorbell, number of new entries in bits 10:0
   * - 0x10C
     - ``Q_HI_PROD``
     - RO
     - 0
     - Producer index, the next entry software fills, bits 9:0
   * - 0x110
     - ``Q_HI_FETCH``
     - RO
     - 0
     - Index of the next descriptor to be fetched, bits 9:0
   * - 0x114
     - ``Q_HI_DONE``
     - RO
     - 0
     - Completion index, the next entry to complete, bits 9:0
   * - 0x118
     - ``Q_HI_ABORT``
     - WO
     - n/a
     - Abort request, tag in bits 7:0
   * - 0x11C
     - ``Q_HI_STATUS``
     - RO
     - 0
     - Pending entries (rung and not completed) in bits 10:0, bit 16 set while a job of the ring is running
   * - 0x140 to 0x15C
     - ``Q_LO_*``
     - as above
     - as above
     - The same eight registers for the normal ring

Writes to a read-only register and accesses to an offset not listed are ignored and answered with PSLVERR. A read that fails returns zero. Accesses to unlisted offsets are also entered in the error log. ``ERR_POP`` and the write-only ring registers read as zero without an error.

Interrupts
~~~~~~~~~~

A status bit in ``IRQ_STATUS`` is set when its ring's completion index advances, or when an error event is entered into the error log or lost (see Error log timing). A completion sets its ring's bit from cycle b + 2, where b is the handshake of the record's B response. Writing 1 clears a bit, and a set event in the same cycle as the clear wins. Each interrupt output is the AND of its status bit and its enable bit.

Error log
~~~~~~~~~

The error log is a FIFO of 16 entries. An event that finds the log full is lost, and so is an event of a source that the log does not take before the source's next event (see Error log timing). A lost event sets the overflow bit and still sets the error status bit. A pop and an entry in the same cycle both take effect. ``ERR_HEAD0`` holds the oldest entry and reads as zero when the log is empty. ``ERR_HEAD1`` holds the address of that entry: the address of the failing burst for codes 1 to 3, the APB offset of the access for codes 4 to 6, the descriptor slot for codes 8 and 9, and zero for code 7.

An AXI error entry is made once per failing burst, however many of its beats fail. The tag of a code 1 entry with ARID 1 to 6 is the tag of the job whose work issued the failing burst, even when later jobs of the ring have issued reads since, and it is zero for a failed descriptor fetch (ARID 0). The tag of a code 7 entry is the tag of the dropped abort. A write of a size above 1024 while the ring holds pending entries is logged with code 5. A slot whose descriptor fetch failed is never reported as a late completion.

.. list-table::
   :header-rows: 1

   * - ``ERR_HEAD0`` bits
     - Field
   * - 3:0
     - Code (below)
   * - 4
     - Ring, 1 for high and 0 for normal
   * - 7:5
     - Channel: 1 read, 2 write, 0 none
   * - 15:8
     - Job tag, 0 when no job applies
   * - 19:16
     - AXI ID of the failing transaction
   * - 31
     - Valid, set when the log holds an entry

A field that does not apply to the event reads as zero (the ring bit of code 6 and the AXI ID of codes 4 to 9).

.. list-table::
   :header-rows: 1

   * - Code
     - Event
   * - 1
     - Read response SLVERR or DECERR on a job's read, or on a descriptor fetch
   * - 2
     - Write response error on a job's data write
   * - 3
     - Write response error on a job record
   * - 4
     - Doorbell that would overflow its ring
   * - 5
     - Write to ``Q_*_BASE`` or ``Q_*_SIZE`` while the ring holds pending entries
   * - 6
     - APB access to an unlisted offset
   * - 7
     - Abort dropped
   * - 8
     - Descriptor rejected by the descriptor check
   * - 9
     - Job completed after its budget (late completion)

Error log timing
~~~~~~~~~~~~~~~~

Cycles are counted in rising edges of ``clk_i``. The access cycle of an APB transfer is its first cycle with ``psel_i`` and ``penable_i`` high, and ``pready_o`` is high in the cycle after it. An AXI beat or response is handshaken in the cycle in which its valid and ready are both high. A descriptor arrives in the job queue three cycles after the handshake of its R beat, also when that beat carries an error response.

An event of code 4, 5 or 6 is entered into the log in the access cycle of its APB transfer. Every other event is raised by one of the twelve sources below, in the cycle given in the table.

.. list-table::
   :header-rows: 1

   * - Source
     - Event
     - Raised in cycle
   * - 0
     - Normal ring, failed descriptor fetch (code 1, ARID 0), once per failing burst
     - r + 3, where r is the handshake of the last R beat of the burst
   * - 1
     - Normal ring, descriptor rejected (code 8)
     - r + 32, where r is the handshake of the descriptor's R beat
   * - 2
     - Normal ring, abort dropped (code 7)
     - The cycle of the drop, see Abort timing
   * - 3
     - Normal ring, error response on a job record (code 3)
     - b + 1, where b is the handshake of the record's B response
   * - 4
     - Normal ring, late completion (code 9)
     - b + 1, with b as for source 3
   * - 5 to 9
     - The events of sources 0 to 4 for the high ring
     - As for sources 0 to 4
   * - 10
     - Error response on a read of a job (code 1, ARID 1 to 6)
     - r + 2, where r is the handshake of the burst's last beat
   * - 11
     - Error response on a data write of a job (code 2, AWID 1 to 6)
     - b + 1, where b is the handshake of the B response

A source holds at most one event and raises at most one per cycle. The log takes at most one held event per cycle. For an event raised in cycle t the rules are:

* The source holds the event from cycle t + 1.
* In every cycle in which at least one source holds an event, the log takes the event of the first holding source after the source it took last, counting upwards and from 11 back to 0. The first search after reset starts at source 0.
* An event taken in cycle t is entered in cycle t + 1, so an event that meets no other is entered two cycles after it is raised.
* When the source still holds an older event in cycle t and the log does not take that event in t, the new event replaces it and the older one is lost. When the log takes the older event in t, nothing is lost.

An APB event and an event taken from a source can be entered in the same cycle, and the APB event is then entered first. The log has room for 16 entries less those it holds, plus one when a pop takes effect in the same cycle. An event that finds no room is lost, so with one free entry the APB event takes it and the other is lost. A pop takes effect in the access cycle of the ``ERR_POP`` write and does nothing while the log is empty.

An entry entered in cycle t is counted in ``ERR_STATUS`` by every read whose access cycle is t + 1 or later, and from then on ``ERR_HEAD0`` and ``ERR_HEAD1`` show it while it is the oldest entry. It sets the error status bit from cycle t + 1. An event lost for want of room in cycle t sets the error status bit and the overflow bit from t + 1. An event lost to a later one of its source sets both bits from t + 2, where t is the cycle in which the later event was raised. A write that clears the overflow bit takes effect from the cycle after its access cycle, unless a loss sets the bit from that same cycle.

As an example, an abort write with access cycle a that is dropped at once in a + 2 is entered in a + 4 at the earliest. An access to an unlisted offset in the next APB transfer, with its access cycle in a + 3 or a + 4, is therefore entered ahead of the code 7 entry.

Rings
-----

A ring is an array of ``Q_*_SIZE`` descriptor slots of 64 bytes at ``Q_*_BASE``. Slot i is at base + 64 i. Software writes descriptors into the slots starting at the producer index and then writes the number of new entries to the doorbell. The producer index advances by that number modulo the size. The instance fetches descriptors in slot order, runs them and completes them in slot order. The completion of a job writes its job record over its own slot, and only after the record's write response has returned does the completion index advance and the ring's interrupt status bit get set. A slot is free again once the completion index has passed it.

A doorbell that would make the number of pending entries exceed the ring size, or any non-zero doorbell on a ring of size zero, is ignored, answered with PSLVERR and logged. A doorbell of zero does nothing. ``Q_*_BASE`` and ``Q_*_SIZE`` can be written only while the ring has no pending entries. A write to ``Q_*_SIZE`` also sets the ring's three indices to zero. A write while entries are pending is ignored, answered with PSLVERR and logged. A size above 1024 is ignored and answered with PSLVERR without a log entry.

Each ring fetches its descriptors ahead of dispatch into a job table. A job takes its entry when the fetch of its slot is issued and frees it when the write response of its record returns, so at most ``JOB_ENTRIES`` jobs of a ring are fetched and not yet completed. ``Q_*_FETCH`` and the job table count a fetch from the cycle after the instance takes it for issue, which is before its AR handshake. A fetch is one INCR burst with ARID 0 of one to eight beats, one descriptor slot per beat from the burst's address upwards. Its length is the smallest of four counts: the entries rung and not yet fetched, the free entries of the job table, the slots up to and including the ring's last slot, and the slots up to the next 512-byte boundary. A ring has at most ``FETCH_BURSTS`` fetches outstanding, each from its issue until its last beat has arrived, and it requests the next fetch as soon as the four counts and this limit allow.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
   * - ``JOB_ENTRIES``
     - 32 for the normal ring, 8 for the high ring
   * - ``FETCH_BURSTS``
     - 2 per ring

A descriptor arrives in the job queue three cycles after the handshake of its R beat, so the descriptors of one burst can arrive in consecutive cycles. An error response on a beat fails the fetch of that beat's slot only (see Errors).

The instance has two engines, the decoder and the encoder, and each ring feeds both. The high ring is served strictly first. A high-ring fetch is issued before any normal-ring fetch that could be issued in the same cycle, and the read burst kept for descriptor fetches serves high-ring fetches only, so a high-ring fetch never waits for a read burst that normal-ring fetches hold. Jobs of one ring are dispatched in slot order, so a job whose engine cannot take it yet holds back the later jobs of its ring while the fetch runs ahead into the free entries of the table.

Each engine takes the jobs of one ring in ring order. A decode starts only when the ring's previous decode has ended its work in the decoder, except that the front end may load the first code block of a decode while the previous decode's last code block is still decoding, and that a normal-ring decode may join a pack (see Packed decode). The normal-ring front end also issues the HARQ and LLR reads of up to two code blocks, of the same decode or the next one, ahead of the code block it is loading, and the high-ring front end issues the reads of one code block at a time. An encode starts only when the ring's previous encode has left the encoder, that is, when its last output write has its response. An encode and a decode of one ring may therefore run at the same time, and so may jobs of the two rings. Of one ring, at most one encode is in flight, and the decodes in flight are limited only by the ring's ``JOB_ENTRIES``. A high-ring decode preempts a normal one at the next layer boundary (see Decoding), and a high-ring encode preempts a normal one within a few cycles (see Encoding).

A descriptor with ``fence`` set is not started until every earlier job of its ring has completed, that is, until the ring's completion index has reached its slot. Software sets it on a job that reads data that an earlier job of its ring writes. Without it, the reads of a job are ordered after earlier writes only by the HARQ rule of the decoder (see HARQ write-back). Completion is always in ring order, whatever the engine.

Descriptors
-----------

A descriptor is 64 bytes, sixteen little-endian 32-bit words with word 0 at the lowest address. Software computes every quantity that needs a division (C, K', Ncb, the E values and their split) following 3GPP TS 38.212 clauses 5.2.2 and 5.4.2.1, and the instance computes k0 and the iteration cap itself.

.. list-table:: Descriptor
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - ``opcode``
     - 0x01 decode, 0x02 encode
   * - 0
     - 15:8
     - ``tag``
     - Job tag, returned in the record and used by abort
   * - 0
     - 16
     - ``bg``
     - 0 for base graph 1, 1 for base graph 2
   * - 0
     - 18:17
     - ``rv``
     - Redundancy version
   * - 0
     - 22:19
     - ``qm``
     - Modulation order, 1, 2, 4, 6 or 8
   * - 0
     - 23
     - ``harq_combine``
     - Add the stored HARQ buffer before the new LLRs
   * - 0
     - 24
     - ``harq_write``
     - Write the combined buffer back to HARQ-out
   * - 0
     - 25
     - ``fence``
     - Start the job only after every earlier job of its ring has completed
   * - 0
     - 31
     - ``done``
     - Must be written as 0, set by the job record
   * - 1
     - 8:0
     - ``z``
     - Lifting size, one of the 51 sizes of TS 38.212 Table 5.3.2-1
   * - 1
     - 20:16
     - ``max_it``
     - Maximum iterations, 1 to 31
   * - 1
     - 31:24
     - ``c``
     - Number of code blocks C, 1 to 255
   * - 2
     - 20:0
     - ``tbs``
     - Transport block size A in bits
   * - 3
     - 13:0
     - ``kp``
     - Code-block size K' in bits, including the code-block CRC when C > 1
   * - 3
     - 30:16
     - ``ncb``
     - Circular-buffer length Ncb, 0 for the full length N
   * - 4
     - 23:0
     - ``e0``
     - E of code blocks 0 to ``e0_count`` - 1
   * - 4
     - 31:24
     - ``e0_count``
     - Number of code blocks that use ``e0``
   * - 5
     - 23:0
     - ``e1``
     - E of the remaining code blocks
   * - 6
     - 31:0
     - ``budget``
     - Cycle budget of the job
   * - 8
     - 31:0
     - ``src_addr``
     - LLR input address (decode), transport block address (encode), any byte alignment
   * - 9
     - 31:0
     - ``harq_in_addr``
     - HARQ buffer read address, 64-byte aligned
   * - 10
     - 31:0
     - ``harq_out_addr``
     - HARQ buffer write address, 64-byte aligned
   * - 11
     - 31:0
     - ``out_addr``
     - Decoded transport block address (decode), output bit stream address (encode), any byte alignment
   * - 12
     - 31:0
     - ``status_addr``
     - Code-block record array, 4-byte aligned

Words 7, 13, 14 and 15 and every bit not listed are reserved. Software should write them as zero, and the instance ignores them. An encode ignores ``max_it``, ``harq_combine``, ``harq_write``, ``harq_in_addr``, ``harq_out_addr`` and ``status_addr``.

Descriptor check
~~~~~~~~~~~~~~~~

Each descriptor is checked when it is fetched, before any data traffic. A descriptor that fails any check completes at once with ``desc_error`` set and no data traffic, and the check is logged with code 8. The checks are:

* ``opcode`` is 0x01 or 0x02.
* ``z`` is one of the 51 lifting sizes, ``qm`` is 1, 2, 4, 6 or 8, and ``c`` is 1 or more. For a decode, ``max_it`` is 1 to 31.
* ``tbs`` is a non-zero multiple of 8.
* For C = 1, K' = A + L with L = 16 when A <= 3824 and L = 24 otherwise. For C > 1, A > 3824, C (K' - 24) = A + 24 and K' - 24 is a multiple of 8, so the transport block carries CRC24A.
* 2Z < K' <= K, where K = 22 Z for base graph 1 and 10 Z for base graph 2, so the filler count F = K - K' is not negative and the circular buffer holds at least one position that is not a filler.
* ``ncb`` is 0 or lies in [K - 2Z, N], where N = 66 Z for base graph 1 and 50 Z for base graph 2. Every filler position is therefore inside the circular buffer.
* ``e0_count`` <= C. ``e0`` is a non-zero multiple of ``qm`` when ``e0_count`` > 0, and ``e1`` is a non-zero multiple of ``qm`` when ``e0_count`` < C.
* For a decode, ``harq_in_addr`` and ``harq_out_addr`` are 64-byte aligned when used, and ``status_addr`` is 4-byte aligned.

An encode is checked against the same list without the items marked for a decode.

A descriptor that passes these checks but whose budget does not cover the job (a decode at a cap of zero, see Budget, or an encode at its static cost, see Encode budget) completes at once with ``budget_hit`` set and no data traffic. It is not logged.

Records
-------

Job record
~~~~~~~~~~

The job record is written over the job's descriptor slot as one 64-byte beat. Words 3 to 15 are written as zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 7:0
     - ``opcode``
     - Copied from the descriptor
   * - 0
     - 15:8
     - ``tag``
     - Copied from the descriptor, 0 after a failed descriptor fetch
   * - 0
     - 16
     - ``tb_crc_pass``
     - The transport-block CRC passed
   * - 0
     - 17
     - ``axi_error``
     - A read or write of the job got an error response
   * - 0
     - 18
     - ``aborted``
     - The job was aborted
   * - 0
     - 19
     - ``desc_error``
     - The descriptor failed its check
   * - 0
     - 20
     - ``budget_hit``
     - The budget cut at least one code block short, or did not cover the job at all
   * - 0
     - 21
     - ``budget_overrun``
     - The budget clock had passed the budget when the record was issued
   * - 0
     - 22
     - ``tb_crc_na``
     - The job is an encode, so there is no transport-block CRC result
   * - 0
     - 31
     - ``done``
     - Always 1
   * - 1
     - 31:0
     - ``cycles``
     - Budget-clock cycles from the job's start to the issue of this record
   * - 2
     - 4:0
     - ``cap``
     - The job's iteration cap, 0 for an encode

``tb_crc_pass`` is set only when every code block was decoded and the CRC over all B bits passes. It is clear for an aborted job, a job with an error, a job with a descriptor error and every encode. ``tb_crc_na`` is set in the record of every job whose descriptor has opcode 0x02, including one rejected by the check, and clear otherwise.

Code-block record
~~~~~~~~~~~~~~~~~

A decode job writes one 32-bit record per code block it decodes, code block r at ``status_addr`` + 4 r. Records of code blocks that were never started (after an abort or an error) are not written.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``crc_pass``
     - CRC24B passed (C > 1 only)
   * - 1
     - ``crc_na``
     - C = 1, so the code block carries no CRC24B
   * - 2
     - ``early_term``
     - Decoding stopped on a zero syndrome
   * - 3
     - ``budget_hit``
     - Decoding stopped at a cap below ``max_it`` without early termination
   * - 4
     - ``read_error``
     - An LLR or HARQ read of this code block got an error response
   * - 5
     - ``harq_suppressed``
     - The HARQ write-back of this code block was suppressed
   * - 6
     - ``done``
     - Always 1
   * - 12:8
     - ``iterations``
     - Iterations run, 0 to the cap
   * - 20:16
     - ``cap``
     - The job's iteration cap

Memory layouts
--------------

LLR input
~~~~~~~~~

The LLRs of a decode job are 8-bit two's-complement values, one byte each, in the order received, which is the bit-interleaved sequence f of TS 38.212 clause 5.4.2.2. Code block r uses E_r bytes starting at ``src_addr`` + E_0 + ... + E_(r-1), where E_r is ``e0`` for r < ``e0_count`` and ``e1`` otherwise. The address can have any byte alignment. A positive LLR favours bit 0, and -128 is read as -127.

HARQ buffers
~~~~~~~~~~~~

The HARQ buffer of code block r holds Ncb bytes, one 8-bit soft value per circular-buffer position d_0 to d_(Ncb-1), starting at the HARQ base address + r Ncb64, where Ncb64 is Ncb rounded up to a multiple of 64. Filler positions are stored as +127. The bytes from Ncb to Ncb64 are not written. A stored byte of 0x80 is read as -127.

Decoded transport block
~~~~~~~~~~~~~~~~~~~~~~~

The decoded bits form one stream of B = A + L bits, the payload followed by its transport-block CRC, with L = 16 when A <= 3824 and 24 otherwise. Stream bit b is placed in byte ``out_addr`` + b / 8 at bit 7 - (b mod 8), so the first bit is the most significant bit of the first byte. Code block r contributes its first K' - L_cb bits at stream offset r (K' - L_cb), with L_cb = 24 for C > 1 and 0 for C = 1. The bits are written as decided even when a CRC fails.

Code-block records
~~~~~~~~~~~~~~~~~~

C consecutive 32-bit little-endian words at ``status_addr``.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Range
   * - Input LLR
     - 8-bit two's complement
     - -127 to +127 (-128 is read as -127)
   * - Soft buffer and HARQ storage
     - 8-bit two's complement, saturating
     - -127 to +127
   * - APP value
     - 10-bit two's complement, saturating
     - -511 to +511
   * - Check-to-variable magnitude (stored)
     - 8-bit unsigned, min1 and min2 before the offset
     - 0 to 255
   * - Offset
     - 4-bit unsigned, per base graph
     - 0 to 15

In the formulas below, sat8 clips to [-127, 127] and sat10 clips to [-511, 511]. A hard decision is 1 when its value is negative and 0 otherwise.

Decoding
--------

Code-block parameters
~~~~~~~~~~~~~~~~~~~~~

For a decode job the instance derives, per code block, K = 22 Z or 10 Z, F = K - K', N = 66 Z or 50 Z, and Ncb = N when the descriptor's ``ncb`` is zero. The circular buffer is d_k = c_(k+2Z) for k = 0 to Ncb - 1, so the filler bits c_K' to c_(K-1) sit at positions K' - 2Z to K - 2Z - 1.

k0 follows TS 38.212 Table 5.4.2.1-2: 0 for rv 0, and floor(n Ncb / (66 Z)) Z for base graph 1 with n = 17, 33, 56 for rv 1, 2, 3, or floor(n Ncb / (50 Z)) Z for base graph 2 with n = 13, 25, 43.

Rate recovery
~~~~~~~~~~~~~

The received sequence is de-interleaved as f_(i + j Qm) = e_(i E/Qm + j), for row i = 0 to Qm - 1 and column j = 0 to E/Qm - 1. Value e_k belongs to the circular-buffer position reached after k non-filler steps from k0: the positions k0, k0 + 1, ... are visited modulo Ncb, filler positions are skipped, and e_k goes to the k-th position not skipped. This is the bit selection of TS 38.212 clause 5.4.2.1 in reverse. When E > Ncb - F, positions are visited more than once and every visit adds its value.

Each code block accumulates in a soft buffer of Ncb entries. The buffer starts from the HARQ buffer read at ``harq_in_addr`` when ``harq_combine`` is set, and from zero otherwise. The contributions are then added one at a time with sat8 after each addition, in this emission order: the columns j are taken in blocks of 64 (j = 0 to 63, then 64 to 127, and so on, the last block shorter), within a block the rows i = 0 to Qm - 1, and within a row the columns of the block in increasing order. Because each addition saturates, this order is part of the result when a position receives several values.

APP load
~~~~~~~~

Column c of the codeword (c = 0 to 67 for base graph 1, 0 to 51 for base graph 2) holds codeword bits c Z to c Z + Z - 1. Its initial APP value for lane l is 0 for the two punctured columns (c < 2). For c >= 2 and q = (c - 2) Z + l, it is +511 when q is a filler position, 0 when q >= Ncb, and the sign-extended soft-buffer entry q otherwise.

HARQ write-back
~~~~~~~~~~~~~~~

When ``harq_write`` is set, the soft buffer after accumulation is written to the HARQ buffer at ``harq_out_addr``, all Ncb bytes, with filler positions written as +127. The write-back of a code block is suppressed when any of that code block's LLR or HARQ reads returned an error response. Its HARQ-out buffer is then left unchanged, and its record sets ``read_error``, and also ``harq_suppressed`` when ``harq_write`` is set.

HARQ reads are ordered after HARQ writes of the same ring by a HARQ order table in each ring, which holds up to ``HARQ_ORDER_DEPTH`` = 8 entries. A code block's HARQ-out range is the Ncb bytes at its HARQ-out address, and its HARQ-in range the Ncb bytes at its HARQ-in address (see HARQ buffers). The rules are:

* When the instance takes a decode code block with ``harq_write`` set into its front end, before any read of that code block, the code block's HARQ-out range enters the table of its ring.
* The entry leaves at the write response of the last burst of the code block's write-back, whether that response is OKAY or an error. When the write-back is suppressed (see above), the entry leaves without a write.
* A HARQ read of a code block is issued only while no entry that entered the table of its ring before the code block's own intake overlaps the code block's HARQ-in range. Two ranges overlap when they share at least one byte. Reads of a range that no older entry overlaps are not held, and HARQ writes of the other ring never hold a read.
* No code block of a ring is taken into the front end while the ring's table holds ``HARQ_ORDER_DEPTH`` entries.

A retransmission queued behind the job that writes its buffer therefore always combines with that job's result. The HARQ-in and HARQ-out ranges of one code block may be equal, because every read of a code block is issued before its own write-back starts.

Layered decoding
~~~~~~~~~~~~~~~~

Decoding runs layered offset min-sum on the base graph lifted by Z. The entry of row i and column j of the base graph carries the shift V_ij of TS 38.212 Tables 5.3.2-2 and 5.3.2-3 for the lifting set of Z, and the circulant shift is V_ij mod Z. Check node l of row i connects to bit (l + V_ij mod Z) mod Z of column j.

An iteration processes every row once, in the layer order of the table below.

.. list-table::
   :header-rows: 1

   * - Layers
     - Rows, base graph 1
     - Rows, base graph 2
   * - 0 to 9
     - 0 38 1 2 13 3 5 12 17 45
     - 13 30 9 6 28 27 20 25 31 15
   * - 10 to 19
     - 28 35 40 43 32 37 44 23 11 10
     - 26 19 40 17 11 22 39 41 18 16
   * - 20 to 29
     - 6 8 39 14 16 15 24 9 7 20
     - 36 12 37 5 1 7 0 3 2 10
   * - 30 to 39
     - 18 19 21 41 26 25 22 36 27 34
     - 35 21 38 34 24 32 4 33 8 14
   * - 40 to 45
     - 29 42 31 30 33 4
     - 23 29 (layers 40 and 41)

For each layer and each lane l < Z, with the edges of the row numbered k = 0, 1, ... in the order they are read, the update is:

#. v_k = sat10(APP_k - c2v_old_k), where c2v_old_k is zero in the first iteration and otherwise the layer's check-to-variable value from the previous iteration.
#. m_k = min(abs(v_k), 255). min1 is the smallest m_k, idx the first k that reaches it, min2 the smallest m_k over k != idx (equal to min1 when the minimum is reached twice). s_k is 1 when v_k < 0, and p is the XOR of all s_k.
#. c2v_k = (-1)^(p XOR s_k) max(M_k - offset, 0), with M_k = min2 for k = idx and min1 otherwise, and offset from ``OMS_OFFSET_BG1`` or ``OMS_OFFSET_BG2``.
#. APP_k = sat10(v_k + c2v_k).

The order in which a layer reads its edges does not change the result, because a tie of the minimum gives min2 = min1. The layer stores min1, min2, idx and the signs s_k as its c2v_old for the next iteration. The offset is sampled when the job is dispatched and holds for the whole job.

Early termination
~~~~~~~~~~~~~~~~~

During an iteration, each layer computes, for every lane below Z, the XOR of the hard decisions of the APP values it reads, before it updates them. Each update also notes whether the sign of APP_k differs from the sign of the value read. If every layer's XOR is zero in every lane and no sign changed during the iteration, the decisions satisfy every parity check, and decoding stops after that iteration with ``early_term`` set.

Decoding runs at most cap iterations, where cap is the job's static cap (see Budget). ``iterations`` counts the iterations run. With a cap of zero no iteration runs, and the decisions are those of the loaded APP values. A code block reports ``budget_hit`` when it stops at cap < ``max_it`` without early termination.

CRC and output
~~~~~~~~~~~~~~

The decoded code block is the hard decisions c_0 to c_(K'-1). When C > 1, ``crc_pass`` is set when the CRC24B remainder of these K' bits is zero. When C = 1 there is no CRC24B, and ``crc_na`` is set with ``crc_pass`` clear. The transport-block CRC is CRC16 when A <= 3824 and CRC24A otherwise, and ``tb_crc_pass`` is set when its remainder over the B bits of the transport block is zero. The generator polynomials are those of TS 38.212 clause 5.1, with a zero initial state and no final inversion.

Packed decode
~~~~~~~~~~~~~

Small normal-ring decode jobs are decoded together in one pass across the lanes as a pack. Member i of a pack occupies lanes i Z to (i + 1) Z - 1, and a pack holds at most G = min(8, floor(384 / Z)) members:

.. list-table::
   :header-rows: 1

   * - Z
     - G
   * - 2 to 48
     - 8
   * - 52
     - 7
   * - 56 to 64
     - 6
   * - 72
     - 5
   * - 80 to 96
     - 4
   * - 104 to 128
     - 3
   * - 144 to 192
     - 2

Only normal-ring decode jobs with C = 1 and Z <= 192 pack. High-ring jobs, encodes and decodes with C > 1 or Z > 192 are always decoded alone.

The normal ring loads its code blocks into two APP banks, one decoding while the other is loaded. A job taken into an empty bank opens a pack there as member 0, and ``PACK_CTRL`` is read at that moment. A later normal-ring decode joins the open pack as its next member when all of the following hold:

* ``PACK_EN`` was set when the pack opened.
* The pack has not started decoding, and the other bank holds a normal-ring decode that has started and not ended. A preempted decode counts as started.
* The pack has fewer than G members.
* The job and member 0 both have C = 1, and Z <= 192.
* The job has the base graph and Z of member 0, and its offset as sampled at dispatch equals member 0's.
* The job's cap is not larger than member 0's cap.

A job that cannot join waits until the open pack has started decoding, and then opens the next pack in the other bank once that bank is free. The members of a pack are therefore consecutive decodes of the normal ring, in ring order. A pack starts decoding in the first cycle in which the core holds no normal-ring decode and no code block is still loading into the pack's bank. A lone job on an idle core therefore starts at once, and packs form only while the core is busy.

The members share one iteration loop. Each member stops by the rules of Early termination with its own cap, and its lanes are not written after it has stopped. The pass ends when every member has stopped. A high-ring decode preempts a pack at a layer boundary as it would a single code block. An abort or an error of one member does not change the pass or the other members.

The members are read out in member order. Each gets its own filler removal, transport-block CRC, output writes, code-block record and job record, as a job decoded alone does. The decoded bits, every record field other than ``cycles`` and ``budget_overrun``, and the HARQ buffers of every member equal those of the same job decoded alone, and none of them depends on ``PACK_CTRL``. A write to ``PACK_CTRL`` takes effect from the next pack that opens. With ``PACK_EN`` clear every job is decoded alone.

Budget
------

Static cap
~~~~~~~~~~

At dispatch each decode job gets one iteration cap for all of its code blocks. It depends only on descriptor fields, the ``MEM_LATENCY`` register (written L below) and the cycles per iteration CPI of the base graph (``CPI_BG1`` or ``CPI_BG2``), so results never depend on memory timing. With ceil64(x) = (x + 63) / 64 rounded down, n_col = 68 or 52, k_sys = 22 or 10, E_max the larger of the E values in use, W = ceil(E_max / (Ncb - F)) the number of passes over the circular buffer, and the constants of the table below:

* R = (``harq_combine`` ? ceil64(Ncb) : 0) + ceil64(E_max), the read beats of one front end
* T_fe1 = (``harq_combine`` ? L + ceil64(Ncb) : 0) + L + ceil64(E_max) + 1 + 2 W + 2 Qm + ceil64((n_col - 2) Z) + n_col + FE_OVH + floor(R / 4) + P, with P = STAGE_BEATS for a normal-ring job and 0 for a high-ring job
* T_fe2 = T_fe1 + (``harq_combine`` and ``harq_write`` ? L + ceil64(Ncb) + floor(ceil64(Ncb) / 4) : 0)
* T_swap = k_sys + SWAP_OVH
* T_tail = k_sys + floor(K' / 512) + 2 + 2 L + TAIL_OVH
* T_0 = L + DESC_OVH + INT_OVH + T_fe1 + T_tail
* X(n) = T_swap + n CPI
* T_pack = ceil64((n_col - 2) Z) + n_col for a packable job (a normal-ring decode with C = 1 and Z <= 192) and 0 for every other job
* cost(n) = T_0 + X(n) + (C - 1) Y(n) + T_pack, with Y(n) = X(n) + T_fe2 for the high ring and Y(n) = max(X(n), T_fe2) for the normal ring

.. list-table::
   :header-rows: 1

   * - Constant
     - Cycles
   * - DESC_OVH
     - 24
   * - FE_OVH
     - 32
   * - SWAP_OVH
     - 32
   * - TAIL_OVH
     - 48
   * - INT_OVH
     - 256
   * - STAGE_BEATS
     - 128

The cap is the largest n from 0 to ``max_it`` with cost(n) <= ``budget``. When cost(0) > ``budget`` the job completes at once with ``budget_hit`` set, a cap of 0 in its record and no data traffic. A job rejected by the descriptor check also reports a cap of 0. The terms floor(R / 4) and floor(ceil64(Ncb) / 4) cover the beats that an encode of the same ring, reading and writing beside the decode, takes on the AXI port. The term P covers the reads that the normal ring issues ahead for its later code blocks. Their beats can take R-channel cycles from the code block whose front end is running, and a read ahead is issued only when room for all of its beats is reserved in a staging buffer of STAGE_BEATS beats, which only the running code block frees. The beats of later code blocks that arrive while one code block's front end runs are therefore at most the room reserved for them at its start plus the room it frees, which is STAGE_BEATS in all. High-ring jobs read nothing ahead. The normal ring's reads ahead wait while a high-ring code block loads and count against the normal ring's 28 read bursts, as its other reads do, so the cost of a high-ring job is unchanged. The term T_pack covers the finalize of a pack member that is in progress when the job's pack starts, which can delay the start by one finalize of that base graph and Z. It applies whether or not packing is on, so a cap never depends on ``PACK_CTRL``. W is found by a bit-serial quotient search and the cap by a sequential search over n. The cap is reported in the job record and in every code-block record. As an example, the decode job with base graph 2, Z = 96, A = 904 (K' = 920), E = 2400, Qm = 4, full Ncb, HARQ combining and a budget of 3,200 on the high ring gets W = 1, R = 113, T_0 = 1,652 and cost(n) = 1,694 + n CPI, so its cap is 6 when CPI <= 251.

Budget clock
~~~~~~~~~~~~

A job's budget clock starts at the later of two events: the doorbell write that made the job visible, and the completion of its predecessor in the same ring. The clock reads zero in the second cycle after its start event (the doorbell's access cycle, or the B handshake of the predecessor's record) and advances by one in every cycle in which it runs. The normal-ring clock does not advance in a cycle in which the high-ring clock advances, nor in the cycle after the B handshake of a high-ring record. The ``cycles`` field of the job record holds the clock in the cycle the record write is granted inside the instance, which is at most four cycles before its AW is issued, and ``budget_overrun`` is set when that value exceeds the budget.

The job completes when the record's write response returns. While every memory round trip takes at most L cycles, no job that passes the budget check completes after its budget. A round trip is counted from an AR handshake to the burst's last R beat when the R channel carries no other beats, and from a burst's last W beat to its B handshake. A job that fails the budget check or the descriptor check completes as soon as its descriptor has been checked, and its record and the error log report its cycles by the same rules as for any other job. When memory is slower the job still completes. If the clock at the write response exceeds the budget although the record did not set ``budget_overrun``, the instance logs a late completion (code 9) with the job's tag. Its event is raised in the cycle in which the completion index advances (see Error log timing).

Abort
-----

A write of a tag to ``Q_HI_ABORT`` or ``Q_LO_ABORT`` records the tag with the ring's producer index P, which counts every doorbell whose access cycle came before that of the abort write. The abort applies to the oldest job of that ring with that tag among the entries from the completion index up to P, that has not completed and that no earlier abort has claimed. Each ring holds up to four unresolved aborts. A fifth is dropped at once and logged with code 7, unless a held abort of the ring is dropped in the same cycle and leaves room for it.

* A job that has not started completes with ``aborted`` set and no data traffic other than its descriptor fetch and its record.
* A running job issues no further code block. The code blocks it has started finish and write their records, the job drains its outstanding transactions and completes with ``aborted`` set. Its output and HARQ-out contents are undefined.
* A job whose record write has been granted inside the instance, but whose record AW has not yet been valid, has ended its work. It completes with ``aborted`` set and ``tb_crc_pass`` clear, and its data traffic and other results are those of a job that was not aborted.
* A job whose record AW has already been issued is not affected. The abort then applies to the next job with that tag below P, if any.
* An abort claims only a job below P. One that matches no job by the time every descriptor below P has arrived is dropped and logged with code 7, so it can never hit a later job that reuses the tag.

Abort timing
~~~~~~~~~~~~

The ``aborted`` flag of every job and the cycle of every code 7 entry follow from the port events by the rules below, with cycles and descriptor arrivals as defined in Error log timing. A job that an abort claims completes with ``aborted`` set, and every other job completes with it clear. The record AW of a job is the AW with AWID 0 and the address of the job's slot.

The descriptors of a ring are numbered from 0 after reset in the order of their fetches, and a descriptor whose fetch fails keeps its number. The arrived count of a ring in cycle c is the number of its descriptors that arrived before c, so a descriptor that arrives in c carries the arrived count of c. Numbers, arrived counts and P are compared modulo 2^16. A number n lies below P when P - n, taken modulo 2^16, is between 1 and 2^15. The arrived count has reached P when it does not lie below P.

An abort write with access cycle a is taken in cycle a + 2, or in a + 3 when a descriptor of the same ring arrives in a + 2. In its take cycle t, the abort claims the oldest job of its ring with its tag that meets four conditions. Its descriptor arrived before t, its descriptor fetch did not fail, no earlier abort has claimed it, and its record AW has not been valid in any cycle up to t. Such a job always lies below P. When no job qualifies, the abort is held if a held abort of the ring is dropped in t. Otherwise it is dropped in t if the arrived count has reached P in t or if the ring holds four aborts at the start of t, counting one that an arrival claims in t, and held if neither applies. A held abort is counted from cycle t + 1, and the held aborts of a ring are ordered by their take cycles.

In every cycle c, the held aborts of a ring follow two rules, which never apply to the same abort.

* When a descriptor with number n arrives in c without an error, the oldest held abort with its tag for which n lies below P claims the job. A held abort never claims a job at or past its P.
* The oldest held abort whose P the arrived count of c has reached is dropped in c. Abort writes, arrivals and claims in the same cycle do not delay the drop.

A ring therefore drops at most one abort per cycle, whether held or just taken. A held abort is dropped at most four cycles after the later of its take cycle and the arrival of the last descriptor below its P. It is dropped in the cycle after that later event unless an older held abort is dropped in that cycle.

The rules above also settle the cycle in which an arrival, a drop, a new abort and four held aborts meet. When a descriptor of the ring arrives in a + 2 of an abort write while the ring holds four aborts, the arrival claim and the drop of a + 2 both take effect and can remove two held aborts. The write is then taken in a + 3 and sees the held aborts that a + 2 left. It can claim the job that arrived in a + 2 only when no held abort claimed that job. When it claims no job, it is held if a held abort is dropped in a + 3, as happens when the descriptor of a + 2 was the last one below the P of a held abort. Otherwise it is dropped in a + 3 if the arrived count has reached its P or four aborts are still held, and it is held if neither applies.

For a job whose record AW is first valid in cycle v and which is the only candidate for an abort, the abort claims it when it is taken in cycle v - 1 or earlier and not when it is taken later. Without a descriptor arrival of the ring two cycles after the write, that is an abort write with access cycle v - 3 or earlier.

Errors
------

An error response (SLVERR or DECERR) on any read or write of a job sets the job's ``axi_error`` flag and is logged with code 1 or 2, the channel, the address and the job's tag. A read burst belongs to the job and the code block whose work issued it (the LLR or HARQ-in read of a code block, or the transport-block read of an encode), so an error on it is charged to that job and code block even when a later job of the ring has already issued its own reads. The job starts no further code block, lets the code blocks in flight finish and completes. A code block with a failed read of its own sets ``read_error`` and suppresses its HARQ write-back, and the code blocks of other jobs are not affected. An error response on a beat of a descriptor fetch completes that beat's slot with opcode and tag zero, ``axi_error`` set and no further traffic. The other slots of the burst are not affected, and the burst is logged once with its address. An error response on a job record write is logged with code 3 and raises the error interrupt, and the completion index still advances.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Two jobs of one ring on one HARQ buffer
     - The later job's HARQ read of an overlapping range is issued after the last write response of the earlier job's write-back to that range, so it combines with the earlier result (see HARQ write-back).
   * - A job's record and its own output, HARQ-out and code-block record writes
     - The record's AW is issued after the write responses of all the job's other writes have returned, so software that reads a record finds the job's results in memory.
   * - Two jobs of different rings on one HARQ buffer
     - The order is free and the result undefined. Software must not do this.
   * - HARQ-in equal to HARQ-out in one job
     - Supported. Every read of a code block precedes its write-back.
   * - Overlapping output or record areas of two decodes, or of two encodes, of one ring
     - The later job's bytes are written after the earlier job's, so the later job's data remains.
   * - Overlapping output areas of a decode and an encode of one ring
     - The order is free and the contents undefined, unless the later job has ``fence`` set, in which case its bytes remain.
   * - A job reading an area that an earlier job of its ring writes
     - With ``fence`` set on the reading job, it reads the written data. Without it, the result is undefined, except for the HARQ rule of the decoder.
   * - Overlapping output areas of jobs of different rings, or an output area overlapping a job's input
     - The order is free and the contents undefined.
   * - Doorbell in the same cycle as a descriptor fetch decision
     - The new entries are visible from the next cycle. No entry is lost.
   * - High-ring and normal-ring fetches that can both be issued in one cycle
     - The high-ring fetch is issued first. A normal-ring fetch that waits for a read burst of its ring never delays a high-ring fetch.
   * - High-ring and normal-ring job records that are both due
     - The high-ring record's AW is issued first. A normal-ring record whose AW waits behind high-ring writes never delays a high-ring record, which takes its turn among the high-ring write clients.
   * - Error responses on several beats of one descriptor fetch
     - Each failing beat fails its own slot. The burst gives one code 1 entry, raised at its last beat, with the burst's address.
   * - Abort against the completion of the same job
     - The abort claims the job when it is taken before the job's record AW is first valid (see Abort timing). Otherwise the job completes normally, and the abort moves on to a later job with that tag below its P or is dropped.
   * - Abort write and a descriptor arrival of its ring in the cycle in which the abort would be taken
     - The arrival is handled first and the abort is taken one cycle later, so it can claim the arriving job.
   * - Two aborts with one tag
     - Each claims a different job, oldest first.
   * - ``IRQ_STATUS`` clear and a new event in one cycle
     - The bit stays set.
   * - ``ERR_POP`` and a new error in one cycle
     - Both take effect, also when the log is full.
   * - Error events of several sources in one cycle
     - The log takes one per cycle in the rotating source order of Error log timing. An event that waits can be lost to a later event of its own source.
   * - An APB error event and an event taken from a source entered in one cycle
     - The APB event is entered first and takes the last free entry. The other is lost.
   * - Descriptor slot rewritten by software before it completes
     - Undefined. The record overwrites the slot.

Encoding
--------

An encode job turns one transport block into the rate-matched and interleaved bit stream of TS 38.212 clauses 5.1 to 5.4.2.2 for one transmission. The code parameters come from the descriptor as for a decode (C, K', Ncb, the E values and rv), and the instance derives K, F, N, k0 and the filler span by the rules of Code-block parameters.

Transport block and segmentation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The transport block is A bits at ``src_addr``, bit a in byte ``src_addr`` + a / 8 at bit 7 - (a mod 8), so the first bit is the most significant bit of the first byte. The address can have any byte alignment. The instance appends the transport-block CRC (CRC16 when A <= 3824, CRC24A otherwise, generator polynomials of TS 38.212 clause 5.1, zero initial state, no inversion), which gives the B = A + L bits b_0 to b_(B-1).

When C = 1, the code block c_0 to c_(K'-1) is b. When C > 1, code block r holds the K' - 24 bits b_(r (K'-24)) to b_((r+1)(K'-24) - 1) followed by their CRC24B. The bits c_K' to c_(K-1) are fillers, which are encoded as zero.

LDPC encoding
~~~~~~~~~~~~~

The codeword x_0 to x_(n_col Z - 1) (n_col = 68 for base graph 1 and 52 for base graph 2) is the unique word whose first K bits are c and which satisfies every parity check of the base graph lifted by Z (the shifts of Layered decoding). Column j holds x_(j Z) to x_(j Z + Z - 1). The circular buffer is d_k = x_(k+2Z) for k = 0 to Ncb - 1, which is the d of TS 38.212 clause 5.3.2, with the fillers at positions K' - 2Z to K - 2Z - 1.

Rate matching and interleaving
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For code block r with E = E_r, where E_r is ``e0`` for r < ``e0_count`` and ``e1`` otherwise, e_k is the bit at the circular-buffer position reached after k non-filler steps from k0: positions k0, k0 + 1, ... are visited modulo Ncb, filler positions are skipped, and e_k is the k-th bit not skipped. When E > Ncb - F, positions are visited more than once. The interleaved sequence is f_(i + j Qm) = e_(i E/Qm + j) for row i = 0 to Qm - 1 and column j = 0 to E/Qm - 1, as in TS 38.212 clause 5.4.2.2.

Output bit stream
~~~~~~~~~~~~~~~~~

The sequences f of code blocks 0 to C - 1 form one stream of G = E_0 + ... + E_(C-1) bits, with code block r starting at stream bit E_0 + ... + E_(r-1). Stream bit g is placed in byte ``out_addr`` + g / 8 at bit 7 - (g mod 8). ``out_addr`` can have any byte alignment. The bits of the last byte after bit G - 1 are written as zero, and no byte outside the ceil(G / 8) bytes of the stream is written. A byte shared by two code blocks is written once.

Encode budget
~~~~~~~~~~~~~

An encode runs no iterations, so its time is static. With L the ``MEM_LATENCY`` register, K = 22 Z or 10 Z, n_col = 68 or 52, NNZ the number of non-zero entries of the base graph (316 for base graph 1 and 197 for base graph 2), E_max the larger of the E values in use and the constants of the table below:

* I = 2 ceil64(K), the intake of one code block
* P = NNZ + ENC_PAR_OVH, its parity
* Y = n_col - 2, its copy into the circular buffer
* O = ceil64(E_max) + 2 Qm, its output
* S = I + P + Y + O + ENC_CB_OVH, one code block through every stage
* T_cb = S for the high ring, and max(I + P, Y + O) + ENC_CB_OVH for the normal ring
* cost = 4 L + DESC_OVH + INT_OVH + TAIL_OVH + ENC_PRE_OVH + S + (C - 1) T_cb

.. list-table::
   :header-rows: 1

   * - Constant
     - Cycles
   * - ENC_PAR_OVH
     - 64
   * - ENC_CB_OVH
     - 64
   * - ENC_PRE_OVH
     - 16

DESC_OVH, INT_OVH and TAIL_OVH are the constants of Static cap. An encode with cost > ``budget`` completes at once with ``budget_hit`` set and no data traffic, and is not logged. Otherwise the budget clock and ``budget_overrun`` follow Budget clock, and while every memory round trip takes at most L cycles the encode completes within its budget, also while a decode of the same ring and jobs of the other ring run beside it.

Preemption
~~~~~~~~~~

The encoder works in stages (intake, parity, copy into the circular buffer, output) that overlap across code blocks. A high-ring encode takes each stage from a normal-ring encode at the stage's next circulant, column or output-beat boundary, and the normal-ring encode resumes from its saved state afterwards. The high ring has a codeword buffer and a circular buffer of its own, so it never waits for a normal-ring code block to finish. The normal-ring output is the same as without preemption.

Abort and errors
~~~~~~~~~~~~~~~~

Abort and AXI errors follow Abort and Errors. An encode that has not started completes with ``aborted`` set and no traffic besides its descriptor fetch and record. A running encode starts no further code block, finishes the code blocks it has started, waits for the responses of its writes and completes with ``aborted`` set. Its output contents are then undefined. An error response on an encode's read or write sets ``axi_error`` and is logged with code 1 or 2 and the encoder's AXI ID. The encode then starts no further code block, finishes the code blocks it has started and completes with ``axi_error`` set and ``aborted`` clear, and its output contents are undefined. An encode writes no code-block records. The encoder reads a transport block up to four bursts ahead of the code block it fills. Once an encode stops on an abort or an error, it still reads the bursts that hold the rest of its running code block's data, and beyond them it issues only the at most two commands it had made before the stop.
