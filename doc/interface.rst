Hunedoara-SCL Interface
=======================

Hunedoara-SCL blind-decodes the PDCCH candidates of up to four NR component
carriers, and it decodes their PBCH with the same engines. During a slot the
demodulator streams that slot's soft bits into the block, and software writes
the slot's candidate table into a shadow configuration bank. The slot strobe at
the end of the slot hands both to the decode side. The block decodes every
distinct (CCE set, payload size) of the table once, unless the CCE-energy
pre-screen finds its CCEs empty, tests each decode against the carrier's RNTIs
or the PBCH CRC, and writes a result descriptor for every match and one status
record for every table entry into two rings in system memory. It raises one
interrupt.

This document gives everything that is seen at the ports and registers of
``hnd_top``. The decoding algorithm, the path metric, the reliability margin and
the metric stop are given in the decoder specification (Hunedoara-SCL Decoder).

Ports
-----

Everything runs on ``clk_i``. Every input is sampled on the rising edge of
``clk_i`` and every output changes only after that edge. The AXI4-Stream, APB4
and AXI4 ports follow their protocols, so only what the block adds to them is
given here.

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Timing and use
   * - ``clk_i``
     - in
     - 1
     - The one clock, 333 MHz.
   * - ``rst_ni``
     - in
     - 1
     - Active low. Asserted asynchronously, released on the second rising edge
       of ``clk_i`` after it goes high.
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - Soft-bit stream, AXI4-Stream slave.
   * - ``s_axis_tready_o``
     - out
     - 1
     - Driven from a flop. Low in reset, in the first cycle after reset and
       during slot turns, high otherwise.
   * - ``s_axis_tdata_i``
     - in
     - 96
     - 16 lanes of 6-bit LLRs, lane j in bits [6j+5:6j].
   * - ``s_axis_tuser_i``
     - in
     - 8
     - CCE address in the store (0 to 255), held for a whole packet.
   * - ``s_axis_tlast_i``
     - in
     - 1
     - Set on the last beat (beat 6) of a packet.
   * - ``slot_strobe_i``
     - in
     - 1
     - One-cycle pulse from the frame timer, synchronous to ``clk_i``.
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - 1 each
     - APB4 slave control.
   * - ``apb_paddr_i``
     - in
     - 12
     - Byte address. Bits [1:0] are ignored.
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data.
   * - ``apb_pstrb_i``
     - in
     - 4
     - Byte-lane write strobes. A lane with its strobe low is not written.
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored.
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data, valid in the access phase of a read.
   * - ``apb_pready_o``
     - out
     - 1
     - Low in reset and in the first cycle after it, then 1 in every cycle
       (no wait states).
   * - ``apb_pslverr_o``
     - out
     - 1
     - Set in the access phase of a failed access.
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1 each
     - AXI4 write address handshake.
   * - ``m_axi_awid_o``
     - out
     - 4
     - Always 0.
   * - ``m_axi_awaddr_o``
     - out
     - 40
     - Burst address, aligned to the record size.
   * - ``m_axi_awlen_o``
     - out
     - 8
     - 3 for a descriptor, 0 for a status record.
   * - ``m_axi_awsize_o``
     - out
     - 3
     - Always 4 (16 bytes).
   * - ``m_axi_awburst_o``
     - out
     - 2
     - Always 1 (INCR).
   * - ``m_axi_awcache_o``
     - out
     - 4
     - Always 4'b0011 (bufferable, modifiable).
   * - ``m_axi_awprot_o``
     - out
     - 3
     - Always 0.
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1 each
     - AXI4 write data handshake.
   * - ``m_axi_wdata_o``
     - out
     - 128
     - One 16-byte beat. Byte b of the beat is bits [8b+7:8b].
   * - ``m_axi_wstrb_o``
     - out
     - 16
     - Always all ones.
   * - ``m_axi_wlast_o``
     - out
     - 1
     - Set on the last beat of each burst.
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1 each
     - Write response handshake. ``m_axi_bready_o`` is low in reset and
       high whenever the block waits for a write response.
   * - ``m_axi_bid_i``
     - in
     - 4
     - Ignored (one ID is used).
   * - ``m_axi_bresp_i``
     - in
     - 2
     - OKAY and EXOKAY are success, SLVERR and DECERR are errors.
   * - ``irq_o``
     - out
     - 1
     - Level, active high, decoded from register bits (see Interrupt).

``hnd_top`` has four parameters, ``NumEngines`` (1 or 2, default 2),
``FastNodes`` (default 1), ``EarlyTerm`` (default 1) and ``AdaptiveList``
(default 1). They change the decode rate and whether early termination and the
adaptive list exist, and the BUILD register reports them. The adaptive list
needs the fast nodes, so a build with ``FastNodes`` = 0 leaves it out whatever
``AdaptiveList`` says. Nothing else at the ports depends on them.

Operation in brief
------------------

The block works in slots. A slot turn starts at each slot strobe while
``CTRL.ENABLE`` is set. SLOT_COUNT counts the turns since reset. The soft bits received
after the swap of turn k-1 (or after reset) and up to the strobe of turn k are
decoded as slot k, with the table that was committed by turn k. Every record and descriptor of that slot carries slot number k. The
decode of slot k runs while slot k+1 streams in, and whatever of slot k is still
pending at turn k+1 is dropped with overrun status.

For example, with six turns behind it, the block collects the soft bits of
slot 7 while software writes the slot 7 table into the shadow bank and sets
COMMIT. The strobe at the end of slot 7 starts turn 7. The shadow bank is copied
into the active bank, the half of the CCE store that holds slot 7 goes to the
decode side, and the stream continues into the other half. The scheduler walks
the slot 7 table, decodes its jobs, and the status records of entries 0 to
count-1 and any descriptors go out to the rings. ``IRQ_PENDING.SLOT_DONE`` is set
once the last slot 7 record is acknowledged. A slot 7 job that has not been
handed off by turn 8 is dropped with overrun status.

Soft-bit stream
---------------

Packets
~~~~~~~

A CCE carries 108 LLRs and arrives as one packet of exactly seven beats.

.. list-table::
   :header-rows: 1
   :widths: 12 30 20 38

   * - Beat
     - Lanes used
     - LLRs
     - TLAST
   * - 0 to 5
     - 0 to 15
     - 16b to 16b+15 (beat b)
     - 0
   * - 6
     - 0 to 11 (12 to 15 ignored)
     - 96 to 107
     - 1

TUSER names the store address of the CCE and must stay the same for all seven
beats. Each lane is a 6-bit two's complement LLR. A positive value favours bit 0,
and the value -32 is read as -31, so the range is symmetric.

The soft bits of a slot go into the ingest half of the CCE store, which has one
valid bit per address. The valid bit of address c is cleared when the first beat
of a packet for c is written and set at its TLAST if the packet had no framing
error. A second packet for the same address in one slot overwrites the first, so
the last packet decides the stored LLRs and the valid bit. All valid bits of a
half are cleared when that half is handed back to the ingest side at a turn.

The block does not relate TUSER to carriers. Software gives each carrier a region
of the store (CCE_BASE and CCE_COUNT), and an entry that names CCE f of carrier c
reads store address CCE_BASE(c) + f onward. The demodulator must use the same
addresses.

Framing errors
~~~~~~~~~~~~~~

Each bad packet is counted once in ERR_FRAMING and sets
``IRQ_PENDING.STREAM_ERROR``, and its CCE stays invalid. The stream then
resynchronizes as follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Error
     - Resynchronization
   * - TLAST on a beat before beat 6
     - The packet ends at that beat, and the next beat starts a new packet.
   * - No TLAST on beat 6
     - Beats are dropped up to and including the next beat with TLAST.
   * - TUSER changes inside a packet
     - Beats are dropped from the changed beat up to and including the next
       beat with TLAST.

A CCE that is part-way in when its half is sealed at a turn is also a framing
error (see Slot turn).

Backpressure
~~~~~~~~~~~~

``s_axis_tready_o`` is high except in reset, in the first cycle after reset and
during a slot turn, so the stream can run at one beat a cycle. A turn holds it
low for at most 16 cycles. Note that the stream is accepted also while
``CTRL.ENABLE`` is clear. The first turn
after ENABLE is set seals everything received into the ingest half since reset
or since its last swap.

Soft-bit contract
~~~~~~~~~~~~~~~~~

The block reads soft bits by store address only, and it neither descrambles nor
reorders them. A candidate of aggregation level L whose CCEs are store
addresses s to s+L-1 takes its rate-matched bit e (0 <= e < 108L) from LLR
(e mod 108) of address s + floor(e/108). Every candidate that covers an address
reads the same 108 LLRs.

So the demodulator must deliver each candidate's LLRs descrambled and in CCE
order, which means that LLR i of the CCE at position p of a candidate is the LLR
of that candidate's rate-matched bit 108p + i after descrambling. This holds
without further work only when every candidate that shares a CCE wants the same
LLRs from it. NR does not guarantee that:

- The PDCCH scrambling sequence restarts at the first bit of each candidate
  (TS 38.211, section 7.3.2.3). A CCE at position 1 of an AL2 candidate and the
  same CCE as an AL1 candidate need different descrambling, and so do
  candidates with different scrambling identities.
- With an interleaved CORESET the REGs of a CCE are spread over the CORESET, and
  with a multi-symbol CORESET a candidate is mapped frequency first across all
  its CCEs in each symbol, so its bits do not run CCE by CCE. The demodulator
  must gather and reorder them per candidate.

The block does not check the contract. Where one copy per address cannot serve
every candidate, software can give candidates separate copies, because the first
CCE of an entry is an index into the carrier's store region and need not be the
NR CCE index. The 256 addresses of a half then limit the number of copies.

PBCH soft bits
~~~~~~~~~~~~~~

A PBCH occasion is 864 soft bits, which the demodulator delivers as eight
CCE-sized packets into eight consecutive addresses of the carrier's store
region, descrambled with the cell-specific sequence of TS 38.211 section
7.3.3.1. Packet j carries rate-matched bits 108j to 108j + 107, so the occasion
reads exactly like an AL8 candidate. Software reserves these addresses, and the
carrier's CCE_COUNT must include them. For example, a carrier whose CORESET has
48 CCEs and whose PBCH sits at CCEs 48 to 55 has CCE_COUNT = 56, and its PBCH
entry has FIRST_CCE = 48. Carrier regions must not overlap. The block checks
neither rule, but an entry that runs past CCE_COUNT is invalid (see
Validation).

Note that an all-zero block passes the PBCH check, because the PBCH CRC has no
leading ones. The DCI check is not open to this, because of its ones term. With
SCREEN_ENABLE set and the reset screen thresholds, a PBCH entry over addresses
that were delivered with every LLR 0 (for example a region that the demodulator
left empty) has energy 0 and is screened (see CCE-energy pre-screen), so the
all-zero codeword cannot pass. With the screen off, or with a threshold of 0 for
its table, such an entry is reported as a PBCH match with payload 0 and margin
0, which passes MARGIN_THRESH at its reset value. Software that cannot rule
such blocks out in that case sets MARGIN_THRESH to 1 or more, or ignores PBCH
descriptors with margin 0.

Registers
---------

Access rules
~~~~~~~~~~~~

Every access takes the two APB cycles (setup and access) and completes without
wait states, except right after reset (see Reset). A write takes effect at the
end of its access cycle, so any part of the block that samples a register in
that cycle still sees the old value. A read returns the register contents as
they stand in its setup cycle, so a change in the access cycle itself shows only
in the next read. Reserved bits read as 0 and
ignore writes.

``apb_pslverr_o`` is set for an access to an unmapped address (a read returns
0), for a write to a read-only register (the write is ignored) and for a write
to the static configuration (the metric-stop boundaries and tables, the gate
thresholds and the screen thresholds) while STATUS.CFG_IDLE is clear (see
Metric-stop tables). The access types are:

- RO: read only.
- RW: read and write.
- RW, static: read and write, but a write is accepted only while STATUS.CFG_IDLE
  is set.
- W1C: writing 1 clears the bit, writing 0 has no effect.
- W1S: writing 1 sets the bit, writing 0 has no effect.

PSTRB applies to every access type, so a W1C or W1S bit acts only when the
strobe of its byte lane is set.

Map
~~~

.. list-table::
   :header-rows: 1
   :widths: 13 20 8 14 45

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x484E0103
     - Block tag and release number (release 1.3).
   * - 0x004
     - BUILD
     - RO
     - 0x00000972
     - Build options (default build shown).
   * - 0x008
     - CTRL
     - RW
     - 0x0000000A
     - Block enable, and the early-termination, adaptive-list and screen
       enables.
   * - 0x00C
     - COMMIT
     - W1S
     - 0
     - [0] commit pending.
   * - 0x010
     - TABLE_COUNT
     - RW
     - 0
     - [6:0] number of table entries (shadow bank).
   * - 0x014
     - MARGIN_THRESH
     - RW
     - see text
     - [11:0] reliability-margin threshold.
   * - 0x01C
     - STATUS
     - RO
     - 0x00000010
     - Turn, walk and job state, and whether the configuration can be written.
   * - 0x020
     - IRQ_ENABLE
     - RW
     - 0
     - [5:0] interrupt enables.
   * - 0x024
     - IRQ_PENDING
     - W1C
     - 0
     - [5:0] pending interrupt causes.
   * - 0x028
     - SLOT_COUNT
     - RO
     - 0
     - [15:0] turns since reset, wraps at 65,536.
   * - 0x02C
     - BUS_ERR_STATUS
     - W1C
     - 0
     - [0] sticky bus error.
   * - 0x030
     - DESC_BASE_LO
     - RW
     - 0
     - [31:0] descriptor ring base, address bits 31:0.
   * - 0x034
     - DESC_BASE_HI
     - RW
     - 0
     - [7:0] descriptor ring base, address bits 39:32.
   * - 0x038
     - DESC_SIZE_LOG
     - RW
     - 0
     - [3:0] ring size is 2^SIZE_LOG records.
   * - 0x03C
     - DESC_WR_IDX
     - RO
     - 0
     - [15:0] hardware write index.
   * - 0x040
     - DESC_RD_IDX
     - RW
     - 0
     - [15:0] software read index.
   * - 0x050 to 0x060
     - STAT_BASE_LO, STAT_BASE_HI, STAT_SIZE_LOG, STAT_WR_IDX, STAT_RD_IDX
     - as above
     - 0
     - Status ring, laid out like the descriptor ring registers.
   * - 0x080
     - CNT_SLOT
     - RO
     - 0
     - [15:0] slot number of the latched counters.
   * - 0x084
     - CNT_JOBS
     - RO
     - 0
     - [15:0] jobs decoded by an engine and not dropped.
   * - 0x088
     - CNT_MERGED
     - RO
     - 0
     - [15:0] walk requests that hit an existing job.
   * - 0x08C
     - CNT_DETECTED
     - RO
     - 0
     - [15:0] records with outcome detected.
   * - 0x090
     - CNT_EARLY
     - RO
     - 0
     - [15:0] records with outcome terminated early.
   * - 0x094
     - CNT_DROPPED
     - RO
     - 0
     - [15:0] records with outcome dropped.
   * - 0x098
     - CNT_INVALID
     - RO
     - 0
     - [15:0] records with the invalid flag.
   * - 0x09C
     - CNT_MISSING
     - RO
     - 0
     - [15:0] records with the missing-CCE flag.
   * - 0x0A0
     - ERR_FRAMING
     - RO
     - 0
     - [31:0] bad stream packets.
   * - 0x0A4
     - ERR_STROBE
     - RO
     - 0
     - [31:0] strobes ignored during a turn.
   * - 0x0A8
     - ERR_DESC_OVF
     - RO
     - 0
     - [31:0] descriptors dropped at a full ring.
   * - 0x0AC
     - ERR_STAT_OVF
     - RO
     - 0
     - [31:0] status records dropped at a full ring.
   * - 0x0B0
     - ERR_BUS
     - RO
     - 0
     - [31:0] error write responses.
   * - 0x0B4
     - ERR_SLOT_LOST
     - RO
     - 0
     - [31:0] slots lost at a full waiting-slot queue.
   * - 0x0B8
     - CNT_ESCALATED
     - RO
     - 0
     - [15:0] jobs whose second pass ran.
   * - 0x0BC
     - CNT_SCREENED
     - RO
     - 0
     - [15:0] jobs retired by the pre-screen.
   * - 0x0C0
     - MSTOP_BOUNDS
     - RW, static
     - see text
     - Metric-stop class boundaries B1 to B3.
   * - 0x100 + 4i
     - ENTRY[i], i = 0 to 63
     - RW
     - 0
     - Table entry i (shadow bank).
   * - 0x200 + 0x40 x c
     - carrier c, c = 0 to 3
     - RW
     - 0
     - Carrier record c (shadow bank), see below.
   * - 0x400 + 0x40 x t + 4i
     - MSTOP_TABLE[t][i], t = 0 to 19, i = 0 to 7
     - RW, static
     - see text
     - Metric-stop table t, [11:0] entry 2i, [27:16] entry 2i + 1.
   * - 0x420 + 0x40 x t
     - GATE_THRESH[t], t = 0 to 19
     - RW, static
     - 0x00000FFF
     - [11:0] escalation-gate threshold of table t.
   * - 0x424 + 0x40 x t
     - SCREEN_THRESH[t], t = 0 to 19
     - RW, static
     - see text
     - [11:0] pre-screen threshold of table t.

All other offsets are unmapped, including 0x018, 0x044 to 0x04C, 0x064 to 0x07C,
0x0C4 to 0x0FC, offsets 0x30 to 0x3C inside each carrier record, 0x300 to
0x3FC, offsets 0x28 to 0x3C inside each table's window and everything from
0x900 up.

The reset values of MARGIN_THRESH, of the class boundaries and of the 20
metric-stop tables are given in the decoder specification, together with the
meaning of the margin and of the metric stop. AL_ENABLE resets to 0 and every
gate threshold to 4095, which sets no limit, as the gate study chose them
(Hunedoara-SCL Decoder, Escalation gate). SCREEN_ENABLE resets to 1, and the
reset values of the 20 screen thresholds come from the pre-screen study in the
decoder specification (Hunedoara-SCL Decoder, CCE-energy pre-screen).
MARGIN_THRESH and CTRL are live registers, the metric-stop tables, their
boundaries, the gate thresholds and the screen thresholds are static
configuration, and none of them is banked.

The error counters count from reset, saturate at 2^32 - 1 and are cleared only
by reset. A counter and BUS_ERR_STATUS take their event in the same cycle as its
pending bit, so a read whose setup cycle is four cycles after the event sees
them (Interrupt).

Fields
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Register
     - Bits
     - Field
   * - ID
     - [31:16]
     - TAG, 0x484E (ASCII "HN").
   * -
     - [15:8]
     - MAJOR, release major number (1).
   * -
     - [7:0]
     - MINOR, release minor number (3).
   * - BUILD
     - [1:0]
     - ``NumEngines`` (1 or 2).
   * -
     - [4]
     - ``FastNodes``.
   * -
     - [5]
     - ``EarlyTerm``.
   * -
     - [6]
     - ``AdaptiveList`` as built, so 0 whenever ``FastNodes`` is 0.
   * -
     - [11:8]
     - log2(N_MAX), 9 in every shipped build.
   * - CTRL
     - [0]
     - ENABLE, reset 0. While clear, slot strobes are ignored and not counted.
   * -
     - [1]
     - ET_ENABLE, reset 1. Enables early termination in a build that has it.
       In a build without it the bit reads back as written and has no effect.
   * -
     - [2]
     - AL_ENABLE, reset 0. Enables the adaptive list. In a build without it
       the bit reads 0 and ignores writes.
   * -
     - [3]
     - SCREEN_ENABLE, reset 1. Enables the CCE-energy pre-screen, which every
       build has. Sampled once per slot at its turn (see Live registers).
   * - STATUS
     - [0]
     - TURN, a slot turn is in progress.
   * -
     - [1]
     - WALKING, the scheduler is walking a table. The ordering of the jobs
       after the walk is not included, so WALKING and IN_FLIGHT can both read
       0 for a short time before the first dispatch.
   * -
     - [2]
     - IN_FLIGHT, at least one job is dispatched and not yet retired.
   * -
     - [3]
     - INGEST_HALF, the store half that receives the stream (0 after reset).
   * -
     - [4]
     - CFG_IDLE, the static configuration can be written. Set while
       ENABLE is clear and the block holds no work: no turn in progress, no slot
       waiting or being walked, and no job waiting for dispatch or dispatched
       and not yet retired (1 after reset).
   * - MSTOP_BOUNDS
     - [7:0]
     - B1, first class boundary (a K value).
   * -
     - [15:8]
     - B2, second class boundary.
   * -
     - [23:16]
     - B3, third class boundary.
   * - MSTOP_TABLE[t][i]
     - [11:0]
     - Entry 2i of table t.
   * -
     - [27:16]
     - Entry 2i + 1 of table t.
   * - GATE_THRESH[t]
     - [11:0]
     - Gate threshold of table t, 4095 for no limit. Reads 0 in a build
       without the adaptive list.
   * - SCREEN_THRESH[t]
     - [11:0]
     - Screen threshold of table t, in energy units per CCE. 0 screens
       nothing.
   * - ENTRY[i]
     - [7:0]
     - FIRST_CCE, first CCE inside the carrier's store region.
   * -
     - [10:8]
     - AL, aggregation level code (0 to 4 for AL1 to AL16).
   * -
     - [13:12]
     - CARRIER.
   * -
     - [19:16]
     - SIZE_MASK, bit p selects payload size Ap of the carrier.
   * -
     - [25:24]
     - PRIO, search-space priority, 0 is the most urgent.
   * -
     - [28]
     - KIND, 0 for a PDCCH entry and 1 for a PBCH entry.

A carrier record holds the following registers, at offsets from 0x200 + 0x40 x c.

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Offset
     - Name
     - Fields
   * - 0x00 + 4j
     - RNTI[j], j = 0 to 7
     - [15:0] RNTI value.
   * - 0x20
     - RNTI_VALID
     - [7:0] bit j enables RNTI[j].
   * - 0x24
     - SIZES
     - A0 in [7:0], A1 in [15:8], A2 in [23:16], A3 in [31:24], payload
       sizes in bits.
   * - 0x28
     - CCE_BASE
     - [7:0] first store address of the carrier's region.
   * - 0x2C
     - CCE_COUNT
     - [8:0] number of CCEs in the region (0 to 256).

A write to TABLE_COUNT whose whole 32-bit word, after the byte-lane merge, is
above 64 stores 64, and a write to CCE_COUNT whose word is above 256 stores 256.
For example, writing 0x80 stores 64 in TABLE_COUNT and writing 0x10000 stores
256 in CCE_COUNT, although their field bits are 0.
Entry and size fields are stored as written, and the walk checks them.

Configuration banks
~~~~~~~~~~~~~~~~~~~

The table (TABLE_COUNT and ENTRY), the carrier records and their RNTIs form a
configuration bank. Software writes and reads the shadow bank only. The scheduler
reads the active bank, which software cannot see.

Writing 1 to COMMIT sets the commit pending bit. The bit is sampled in the strobe
cycle of each turn. If it is set, the whole shadow bank is copied into the active
bank at the end of that cycle and the pending bit clears. The shadow keeps its
contents, so software rewrites only what changes from slot to slot (for example
the table, with the RNTIs written once). A turn with no commit pending keeps the
active bank, so the same table is walked again for the new slot.

An APB write whose access cycle is the strobe cycle lands in the shadow after the
copy, so it belongs to the next commit. A COMMIT write in the strobe cycle sets
the pending bit for the next turn. This holds also when a commit was already
pending, in which case the copy is made and the bit is set again.

A walk latches the four carrier records of the active bank when it starts, and
every job carries its carrier's RNTIs from then on. A later commit therefore
never changes what a job or a result of an older slot uses, and records written
for entries that were never walked do not read the bank at all.

Metric-stop tables
~~~~~~~~~~~~~~~~~~

A decode with the metric stop uses one of 20 tables, chosen by the job's
aggregation level and by the class of its code size. The class of a job is the
number of class boundaries that its K = A + 24 reaches::

    class = (K >= B1) + (K >= B2) + (K >= B3)

so it is 0 to 3, and the job uses table t = 4c + class, where c is the AL code
(0 for AL1 up to 4 for AL16). A PBCH job is an AL8 job with K = 56. The boundaries are meant to
ascend, but the count is well defined in any order. For example, with B1 = 60,
B2 = 100 and B3 = 140, an AL16 job with A = 140 (K = 164) reaches all three and
uses table 19, an AL1 job with A = 16 (K = 40) reaches none and uses table 0,
and an AL4 job with K = 100 uses table 10. With all three boundaries at 255,
every job is class 0.

Each table t also has a gate threshold, GATE_THRESH[t], at offset 0x20 of its
window. The escalation gate of the adaptive list uses the threshold of the
job's table, scaled by the job's mean channel magnitude as the metric stop
scales its entries, and 4095 sets no limit (Hunedoara-SCL Decoder, Adaptive
list). So the AL4 job with K = 100 above is gated by GATE_THRESH[10] at 0x6A0.
In a build without the adaptive list the 20 thresholds stay mapped, read 0 and
keep nothing that is written.

Each table t also has a screen threshold, SCREEN_THRESH[t], at offset 0x24 of
its window, which the pre-screen uses for the jobs of that table (see
CCE-energy pre-screen). The same AL4 job with K = 100 is screened against
SCREEN_THRESH[10] at 0x6A4.

The boundaries, the tables, the gate thresholds and the screen thresholds are
static configuration. A write to MSTOP_BOUNDS or to any MSTOP_TABLE, GATE_THRESH
or SCREEN_THRESH register whose access cycle has STATUS.CFG_IDLE = 0 completes
with PSLVERR and changes nothing, in every build. With CFG_IDLE = 1 it writes as
usual, under PSTRB. Reads are always allowed. Software therefore loads the
tables and the boundaries after reset or after clearing ENABLE and waiting for
CFG_IDLE, and then sets ENABLE. CFG_IDLE stays 1 until ENABLE is set, since no
work can start while ENABLE is clear.

Each engine copies the job's table with its gate threshold when it starts the
decode, and keeps the copy until the job retires, through both passes of an
escalated job, and the pre-screen reads the boundaries and the screen
thresholds while the slot is walked. Because all of them can change only while
CFG_IDLE is set, every job uses what was written before the block was last
enabled, and the cycle in which a job reads them is not visible at the ports.

The rule replaces the live table writes of release 1.1 for two reasons. A table
takes eight writes, and a copy could fall between two of them, which would give
a job a table that nobody fitted. And a boundary written between a job's class
choice and its copy would give the job a table fitted at another K. With the
static rule, the expected result of a job never depends on the design's timing.

Release 1.1's MSTOP_TABLE (0x0C0 to 0x0DC, the release 1.0 single table) and
MSTOP_TABLE_L (0x300 to 0x39C, one table per level) are removed, and their
offsets are unmapped except 0x0C0, which now holds MSTOP_BOUNDS. Software for
release 1.1 writes the table of level c to tables 4c to 4c + 3 instead, or to
table 4c alone with the boundaries at 255.

Live registers
~~~~~~~~~~~~~~

CTRL.ET_ENABLE, CTRL.AL_ENABLE and MARGIN_THRESH act on decodes that are
already under way, so the cycle in which each one is read is fixed here. Let t
be the access cycle of a write, the cycle in which PSEL, PENABLE and PREADY are
all high. The register holds the new value from cycle t + 1, and the engines
read it straight from the register with no copy in between.

An engine reads all three once per job, in the cycle in which it takes the
job, and keeps them to the end of the job, through both passes of an escalated
job. We call the cycle after that F. It is the first cycle that the
descriptor's cycles field counts. The engine flags each match whose margin is
at least the MARGIN_THRESH it read, and the result writer writes a descriptor
for a flagged match and drops the others, without looking at the register
again.

We latch MARGIN_THRESH with the enables because the engine decides from it
whether a first pass ends the job or goes to the gate. If the writer compared
each match again when it takes it, as release 1.1 did, a threshold raised in
between could make the engine keep a first-pass match and skip the second
pass, and then make the writer drop that match, so the job would end with
neither result. An enable that changed between the two passes of a job would
mix the rules in a similar way.

.. list-table::
   :header-rows: 1
   :widths: 32 30 38

   * - Register
     - Read in cycle
     - The new value applies if
   * - CTRL.ET_ENABLE, CTRL.AL_ENABLE, MARGIN_THRESH
     - F - 1, once per job
     - t <= F - 2
   * - CTRL.SCREEN_ENABLE
     - T, once per slot
     - t <= T - 1

CTRL.SCREEN_ENABLE works by slot rather than by job. The scheduler samples it
in the strobe cycle T that starts a slot's turn, and that value holds for every
job of the slot, so a write takes effect at the next turn. For example, a write
whose access cycle is the strobe cycle itself leaves the slot of that turn as
it was and applies from the following turn.

F is not seen at the ports, but the following bounds place it. In the table, T
is the strobe cycle that started the turn of the job's slot, C is the cycles
field of a descriptor of the job, t_first is the cycle of the AW handshake or
of the first W handshake of that descriptor (the bounds hold for either), and
t_beat3 is the W handshake of its beat 3. t_rec is the AW handshake or the W
handshake of the status record of an entry that names the job, where the job is
not dropped. m is the cycle in which the result writer takes a match from the
engine.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bound
     - Holds for
   * - F >= T + 5
     - Every job of the slot.
   * - m >= F + C + 1
     - Every match of the job.
   * - m <= t_first - 2 and m <= t_beat3 - 5
     - The match that the descriptor reports.
   * - F <= t_rec - 9 and m <= t_rec - 9
     - The job and every match of it, whether the match was flagged or not.

F >= T + 5 holds because the walk of a slot starts only after its swap. The
walk, code construction and rate recovery add many more cycles, so it is a safe
limit rather than a tight one. The limits m <= t_first - 2 and m <= t_beat3 - 5
are met exactly when the writer has nothing queued ahead and the bus does not
stall. There is no bound in the other direction, because an engine holds its
result until the writer takes it, and the writer waits for the records queued
ahead, for AWREADY and WREADY, and for write responses while four bursts are
outstanding.

Put together, a write with access cycle t reaches a job of a slot as follows.
Between the two limits either value is correct. The et_enabled and al_enabled
fields of a descriptor tell which enables its job ran with.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Register
     - New value if
     - Old value if
   * - ET_ENABLE, AL_ENABLE, MARGIN_THRESH
     - t <= T + 3
     - t >= t_first - C - 4 or t >= t_beat3 - C - 7 for a descriptor of the
       job, or t >= t_rec - 10
   * - SCREEN_ENABLE
     - t <= T - 1
     - t >= T

For example, take a descriptor with cycles 1500 whose AW handshake is in cycle
10,000. Its engine took the job in cycle 8496 or earlier (F <= 8497). A write of
ET_ENABLE, AL_ENABLE or MARGIN_THRESH with access cycle 8496 or later therefore
did not reach the job.

Slot turn
---------

Cycle by cycle
~~~~~~~~~~~~~~

A turn starts in cycle T when ``slot_strobe_i`` is high, ENABLE is set and no
turn is in progress. S is the swap cycle, with T+3 <= S <= T+16.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Events
   * - T
     - A beat accepted in T belongs to the ending slot, and a good TLAST in T
       makes its CCE valid in the sealed half. The commit bit is sampled and the
       bank is copied at the end of T. SLOT_COUNT increments and reads k from
       T+1. The walk, if one is running, still reads the old active bank in T.
       STATUS.TURN reads 1 from T.
   * - T+1
     - TREADY is low. The scheduler aborts every job of the decoding slot that
       is dispatched and not handed off (see below).
   * - T+2 to S
     - Rate recovery finishes its store reads. TREADY stays low.
   * - S
     - The halves swap. The released half goes to the ingest side with all its
       valid bits cleared, and the sealed half goes to the decode side.
   * - S+1
     - TREADY may rise, STATUS.TURN reads 0, STATUS.INGEST_HALF has toggled, and
       a strobe can start the next turn.

A strobe from T+1 up to and including S is ignored, counted in ERR_STROBE and
sets ``IRQ_PENDING.STREAM_ERROR``. A strobe held high for two cycles is thus one
turn and one strobe error. A strobe while ENABLE is clear does nothing.

A CCE that is part-way in at T is counted as one framing error at the seal and
is invalid in the sealed half. Its remaining beats are dropped after the swap
up to its TLAST and are not counted again.

Abort cut point
~~~~~~~~~~~~~~~

The one cut point is the handoff of an engine's result to the result writer. A
job whose engine offers its first result beat in the abort cycle (T+1) or
earlier is handed off, so all its result beats are delivered and its descriptors
are written as usual. Every other job of the decoding slot, whether queued,
dispatched, in code construction, in rate recovery or decoding, is dropped and
retired once with outcome dropped. A retire of a handed-off job in the abort
cycle is applied normally. So a handoff in the abort cycle wins over the abort,
and every dispatched job is retired exactly once.

Seen from the rings, every job of the ending slot is either reported in full
(all its descriptors and its outcome) or dropped with no descriptor. Jobs of
slot k+1 are dispatched only after every job of slot k has retired.

Waiting slots
~~~~~~~~~~~~~

The scheduler holds one decoding slot, which is being walked, is decoding or is
still handing its records to the result writer, and a queue of up to four waiting
slots. Each turn pushes the new slot into the queue. A slot becomes the decoding
slot once every record and the end of the previous slot have been handed to the
result writer and the swap of its turn has happened.

A turn also changes the slots already there:

- If the decoding slot is still being walked, the walk finishes in drop mode.
  The walk reads entries ahead of their requests, at most one a cycle from the
  swap of the slot's turn, and which entries a strobe during the walk finds read
  is free within that limit. An entry that the walk had started reading by cycle
  T is finished from its latched fields, and every job created so far is dropped
  without dispatch. The entries after it get records without reading the bank
  (see Not-walked records).
- If the decoding slot has finished its walk, its jobs are dropped at the cut
  point above, and its records follow the entry outcome rules.
- Every waiting slot that has not started its walk is closed. It gets a
  not-walked record for each of its entries 0 to count-1 when its turn to
  decode comes.
- If the queue already holds four slots, the new slot is lost. It gets no record
  and no slot end, ERR_SLOT_LOST counts it and ``IRQ_PENDING.OVERRUN`` is set.

So only the newest slot is ever walked, and only while no strobe has come since
its own turn, which is why the active bank always holds its table.

For example, if the bus stalls during slot 1's records, turns 2 to 5 fill the
queue (slots 2 to 4 closed, slot 5 waiting) and turn 6 loses slot 6 while
closing slot 5. Once the bus recovers, slot 1 completes and slots 2 to 5 get
not-walked records for their entries. Slot 7 and later are lost while the
queue stays full. A slot that is lost leaves a gap in the slot numbers of the
records.

Table walk
----------

Validation
~~~~~~~~~~

The walk reads the entries of the active bank in table order and issues one
request a cycle for each selected size position of each entry, in ascending
position. The selected positions of a PDCCH entry are the set bits of its
SIZE_MASK, and their sizes are the carrier's A0 to A3. A PBCH entry has position
0 alone selected, with the size A = 32 of the PBCH payload (TS 38.212 section
7.1.1), whatever the carrier's sizes are. So a carrier keeps its four DCI sizes
when it also decodes PBCH.

An entry is invalid if any of the following holds, and its record sets every
reason that applies.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Reason
     - Kind
     - Condition
   * - bad_al
     - both
     - AL code above 4.
   * - empty_mask
     - PDCCH
     - SIZE_MASK is 0.
   * - size_range
     - PDCCH
     - A selected size A is below 12 or above 140.
   * - k_above_e
     - PDCCH
     - A selected size has K = A + 24 above E = 108 x 2^AL.
   * - cce_range
     - both
     - FIRST_CCE + 2^AL is above the carrier's CCE_COUNT, or CCE_BASE +
       FIRST_CCE + 2^AL is above 256.
   * - pbch_form
     - PBCH
     - AL code other than 3 (AL8), or SIZE_MASK other than 0.

k_above_e and cce_range are checked only for an AL code of 4 or less, and
cce_range uses the entry's own AL for both kinds. For example an AL1 PDCCH entry
with A = 85 is invalid (K = 109 > 108), a PBCH entry with AL code 5 sets bad_al
and pbch_form, and a PBCH entry at AL4 with SIZE_MASK = 1 sets pbch_form alone
(and cce_range if its four CCEs leave the region). An invalid entry creates no
job.

A valid entry whose CCE set contains an address with a clear valid bit in the
decode half is missing a CCE. It creates no job, so stale soft bits are never
decoded.

Jobs
~~~~

A job is one decode of a key {carrier, first CCE, AL, A}. A request whose key
matches an existing job of the slot is merged into it and counted in
CNT_MERGED, and other requests create a job. Two entries that name the same CCE
set and size, or two size positions of one entry with equal sizes, therefore
share one job. The kind is not part of the key, so a PBCH entry and an AL8 PDCCH
entry with a 32-bit size over the same CCEs also share one job, and the merge is
counted as any other. A job carries two flags, DCI and PBCH, which are set when
at least one PDCCH entry or PBCH entry names it. The DCI flag enables the RNTI
checks of the decode and the PBCH flag its PBCH check (see Result descriptor).
The slot has room for 64 jobs. A request that matches no job and finds the job
table full gets outcome dropped for its size position and sets
``IRQ_PENDING.OVERRUN``. A matching request merges also when the table is full.
When the table fills in the middle of an entry, the entry's higher size
positions are the ones dropped.

Each entry keeps, per size position, the index of its job and a pending bit. A
retire clears every pending bit that holds the retired job index, including
both positions of an entry with two equal sizes. The record of an entry is
issued once no pending bit of it is left and every earlier entry's record has
been issued, so records leave in table order whatever order the engines finish
in.

A job takes the lowest PRIO of all entries that name it, of either kind. PBCH
jobs are ordered, dispatched, dropped and retired like every other job. Jobs are
dispatched in this order: PRIO 0 first, then the larger AL first (AL16 down to
AL1), then the order in which the walk created them. At most 16 jobs are in
flight. Dispatch of a slot starts after its walk.

CCE-energy pre-screen
~~~~~~~~~~~~~~~~~~~~~

Most candidates of a slot are empty, and their soft bits are noise at the
scale that the demodulator's gain control sets. The pre-screen finds them from
the energy of their CCEs before any decode, so an empty candidate never takes
an engine. It is in every build, and CTRL.SCREEN_ENABLE turns it on or off for a
whole slot.

The energy of a CCE is the sum of the magnitudes of its 108 LLRs, with -32
counting as 31, and lanes 12 to 15 of beat 6 do not count. It lies between 0 and
108 x 31 = 3,348 and belongs to the packet that the CCE's LLRs come from, the
last one for its address in the slot. The energy S of a job is the sum of the
energies of its AL CCEs, store addresses CCE_BASE + FIRST_CCE onward.

With the screen enabled for the job's slot, a job is screened when::

    S < T x AL

where T = SCREEN_THRESH[t] is the screen threshold of the job's table
t = 4c + class (see Metric-stop tables), in energy units per CCE. T = 0 screens
nothing. For example, an AL4 job of table 10 with SCREEN_THRESH[10] = 300 is
screened when its four CCEs together hold less than 1,200, however that energy
is shared among them. At 1,200 or more it is not screened.

A screened job is never dispatched and takes no engine, so it writes no
descriptor. It retires after the walk, once every entry has been linked to its
jobs and before the first dispatch of the slot. A later entry that names the
same job, of either kind, therefore finds it still pending, and the one retire
clears the pending bits of every entry that names it. The records show the job
in size_screened (see Status record and Entry outcome), and CNT_SCREENED counts
it. No engine result of the slot can retire while screened jobs retire, and
the screened retires stop in the strobe cycle, before the drops of that strobe
begin, so a screened retire never meets another retire. A strobe during the
walk or before the screened jobs have retired discards the screen's verdicts
still in flight and drops every job of the slot that has not retired, screened
or not, so each job still retires exactly once.

The reset thresholds fit the gain control of the demodulator model, which puts
the noise at 6 soft-bit units (Hunedoara-SCL Decoder, CCE-energy pre-screen).
A handset derives its own thresholds from its noise estimate and loads them
while CFG_IDLE is set. Tests that feed all-zero soft bits to reach an engine
must clear SCREEN_ENABLE, because an all-zero candidate is screened by any
threshold above 0.

Entry outcome
~~~~~~~~~~~~~

A job has an outcome for each kind of entry. For PDCCH entries it is detected if
at least one of its RNTI descriptors passed the margin threshold (written, or
lost at a full ring), and for PBCH entries if its PBCH descriptor did. With the
adaptive list, these are the descriptors of the job's last pass.
Otherwise the outcome is terminated early if the engine ended the job early,
and not detected if it did not. An aborted job, and a request that found the
job table full, count as dropped for both kinds. A screened job counts as
neither detected nor terminated early, for both kinds. Every entry uses the
outcome of its own kind, so a PBCH match never makes a PDCCH entry detected, nor
the other way round.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Entry
     - Record
   * - invalid
     - outcome not detected, invalid = 1, reason bits set.
   * - missing a CCE
     - outcome not detected, missing_cce = 1.
   * - any job detected
     - outcome detected.
   * - else any job dropped
     - outcome dropped.
   * - else every job not screened terminated early, and at least one job
       was not screened
     - outcome terminated early.
   * - otherwise
     - outcome not detected.

So an entry whose jobs were all screened is not detected. The bits
size_detected, size_early, size_dropped and size_screened give the outcome of
each selected position's job, for the entry's kind, and a screened position sets
size_screened alone. A PBCH entry reports on bit 0 of each. lost_desc is set if
a descriptor of the entry's own kind was lost at a full ring for any of its
jobs. An entry that the walk reached in a slot whose walk was cut by a strobe
has every job dropped, so its outcome is dropped unless it is invalid or missing
a CCE.

Not-walked records
~~~~~~~~~~~~~~~~~~

An entry of a closed slot, and an entry after the cut of a drop-mode walk, gets a
record with slot, entry, outcome dropped and not_walked = 1. Every other field is
0. These records never read the bank.

Slot end
~~~~~~~~

Every slot that is not lost gets exactly count records, in table order, and then
a slot end, also when count is 0. The per-slot counters are latched when the
slot end is handed to the result writer, also for an empty or closed slot. The
slot is done when its slot end is reached and every record of it has its write
response or was dropped at a full ring. That raises ``IRQ_PENDING.SLOT_DONE``
once per slot, in slot order.

Results
-------

Rings
~~~~~

Descriptors and status records go to two rings. Each ring has a base, a size of
2^SIZE_LOG records, a hardware write index WR_IDX and a software read index
RD_IDX, both 16 bits and counted modulo 2^16. The record with index i is written
at base + (i mod 2^SIZE_LOG) x record size, with 64 bytes for a descriptor and
16 bytes for a status record. The base bits below the record size are ignored, so
a burst never crosses a 4 KB boundary.

The writer checks each record for room when it takes the record from its
queue. With W the ring's WR_IDX plus the records taken earlier whose AW has not
been accepted yet, the ring is full when (W - RD_IDX) mod 2^16 >= 2^SIZE_LOG. A
record that meets a full ring is dropped, never waits, is counted in
ERR_DESC_OVF or ERR_STAT_OVF, and sets ``IRQ_PENDING.RING_OVERFLOW``. Otherwise
WR_IDX increments at the record's AW handshake. Software consumes records and
then writes RD_IDX. An RD_IDX outside WR_IDX - 2^SIZE_LOG to WR_IDX makes the
ring look full.

A descriptor is one INCR burst of four beats, and a status record is one beat.
At most four bursts are outstanding (AW issued, B not yet received), and their
W beats follow the AW order. The W beats of a burst can be offered from the
cycle its AW is offered, so they can be accepted before the AW handshake, as
AXI4 allows. An error response sets ``BUS_ERR_STATUS``, counts in ERR_BUS and
sets ``IRQ_PENDING.BUS_ERROR``, and the record still counts as written. WR_IDX
is never rolled back.

Because WR_IDX counts a record at its AW handshake, a record below WR_IDX can
still be on its way to memory. Every record of a slot has landed once the slot
is done (see Slot end), so software reads a slot's records after
``IRQ_PENDING.SLOT_DONE`` rather than on a change of WR_IDX.

Within a ring, records are written in index order. Between the rings the order
is free, except that the AW of a status record is offered only after the write
responses of every descriptor of its entry's jobs.

Result descriptor
~~~~~~~~~~~~~~~~~

A descriptor reports one match of one job whose margin is at least the
MARGIN_THRESH that the job latched (see Live registers). A match below the
threshold is dropped without count. An escalated job reports only the matches
of its second pass. A match is
either an RNTI match (kind 0), which needs the job's DCI flag, or a PBCH match
(kind 1), which needs its PBCH flag. A job gives at most one RNTI descriptor per
distinct valid RNTI value and at most one PBCH descriptor. When two valid RNTI
indices hold the same value, the lower index is reported. The descriptors of a
job are written in increasing RNTI index, followed by its PBCH descriptor.

A PBCH descriptor has kind = 1, rnti_idx = 0, rnti = 0 and a = 32, and its
payload is the 32 bits a' of TS 38.212 section 7.1.1 in their transmitted order
(the order in which they enter the CRC). Undoing the payload interleaving and
scrambling of TS 38.212 sections 7.1.1 and 7.1.2 is left to software, because
the scrambling depends on SFN bits that the payload itself carries. Its other
fields have the same meaning as for an RNTI match. The entry field of either
kind names the lowest table index that names the job, whatever the kind of
that entry.

Beat b of a descriptor is bytes 16b to 16b+15, and beat bit j is bit (j mod 32)
of 32-bit word 4b + floor(j/32). Reserved bits are written as 0.

.. list-table:: Beat 0
   :header-rows: 1
   :widths: 14 18 18 50

   * - Beat bits
     - Word, bits
     - Field
     - Contents
   * - [15:0]
     - 0, [15:0]
     - slot
     - Slot number.
   * - [21:16]
     - 0, [21:16]
     - entry
     - Lowest table index that names the job.
   * - [23:22]
     - 0, [23:22]
     - carrier
     - Carrier.
   * - [31:24]
     - 0, [31:24]
     - first_cce
     - FIRST_CCE of the entries that name the job.
   * - [34:32]
     - 1, [2:0]
     - al
     - AL code.
   * - [39:35]
     - 1, [7:3]
     - reserved
     -
   * - [47:40]
     - 1, [15:8]
     - a
     - Payload size A in bits.
   * - [50:48]
     - 1, [18:16]
     - rnti_idx
     - Index of the matching RNTI, 0 for a PBCH match.
   * - [51]
     - 1, [19]
     - kind
     - 0 for an RNTI match, 1 for a PBCH match.
   * - [63:52]
     - 1, [31:20]
     - reserved
     -
   * - [79:64]
     - 2, [15:0]
     - rnti
     - RNTI value, 0 for a PBCH match.
   * - [91:80]
     - 2, [27:16]
     - metric
     - Path metric of the reported path.
   * - [95:92]
     - 2, [31:28]
     - reserved
     -
   * - [107:96]
     - 3, [11:0]
     - margin
     - Reliability margin.
   * - [111:108]
     - 3, [15:12]
     - reserved
     -
   * - [117:112]
     - 3, [21:16]
     - job
     - Job index (0 to 63) inside the slot. Jobs are counted from 0 in the
       order in which the walk creates them, screened jobs included.
   * - [127:118]
     - 3, [31:22]
     - reserved
     -

Beats 1 and 2 hold the payload a_0 to a_(A-1), where a_0 is the first payload
bit (the first bit of the first DCI field, or a'_0 of a PBCH). Bit a_i is placed
at beat 1 bit 127-i for i < 128 and at beat 2 bit 255-i for i >= 128. All other
bits of the two beats are 0. In words, word 7 holds a_0 to a_31 from bit 31
down, word 6 holds a_32 to a_63, and so on, and word 11 bits [31:20] hold a_128
to a_139. For example, a 40-bit payload fills word 7 and bits [31:24] of word 6,
and words 4, 5 and 8 to 11 are 0.

.. list-table:: Beat 3
   :header-rows: 1
   :widths: 14 18 18 50

   * - Beat bits
     - Word, bits
     - Field
     - Contents
   * - [15:0]
     - 12, [15:0]
     - cycles
     - Engine cycles spent on the job, saturating at 65,535. The count starts
       in cycle F, the cycle after the engine takes the job, and stops before
       the engine loads the result of the job's last pass, so an unsaturated
       count C puts the first result beat on offer to the writer in cycle
       F + C + 1 (see Live registers). For an escalated job it covers both
       passes, the gate and the restart.
   * - [18:16]
     - 12, [18:16]
     - path
     - List slot of the reported path.
   * - [19]
     - 12, [19]
     - early_build
     - The build has early termination (``EarlyTerm``).
   * - [20]
     - 12, [20]
     - et_enabled
     - The CTRL.ET_ENABLE value the decode ran with, as it stood in cycle
       F - 1, the cycle in which the engine took the job. The bit is recorded in every build,
       so with early_build = 0 it shows the control bit although no early
       termination ran.
   * - [25:21]
     - 12, [25:21]
     - list
     - List size of the pass that reported the match, 2 or 8.
   * - [26]
     - 12, [26]
     - al_enabled
     - The CTRL.AL_ENABLE value the job ran with, read in cycle F - 1 like
       et_enabled and recorded in every build.
   * - [27]
     - 12, [27]
     - escalated
     - The job ran a second pass.
   * - [127:28]
     - 12 [31:28] to 15
     - reserved
     -

The metric, the margin and the list slot are defined in the decoder
specification. For example, a job that the first pass with a list of 2 decodes
gives list = 2, al_enabled = 1 and escalated = 0, one that needs the second pass
gives 8, 1 and 1, and every job with AL_ENABLE clear, as in every job of a build
without the adaptive list, gives 8, 0 and 0.

Status record
~~~~~~~~~~~~~

A status record is one beat. Bit j is bit (j mod 32) of word floor(j/32), and
reserved bits are written as 0.

.. list-table::
   :header-rows: 1
   :widths: 14 18 18 50

   * - Bits
     - Word, bits
     - Field
     - Contents
   * - [15:0]
     - 0, [15:0]
     - slot
     - Slot number.
   * - [21:16]
     - 0, [21:16]
     - entry
     - Table index.
   * - [23:22]
     - 0, [23:22]
     - reserved
     -
   * - [25:24]
     - 0, [25:24]
     - outcome
     - 0 not detected, 1 detected, 2 terminated early, 3 dropped.
   * - [26]
     - 0, [26]
     - invalid
     - The entry failed validation.
   * - [27]
     - 0, [27]
     - missing_cce
     - A CCE of the entry was not received.
   * - [28]
     - 0, [28]
     - lost_desc
     - A descriptor of one of its jobs was dropped at a full ring.
   * - [29]
     - 0, [29]
     - not_walked
     - The entry was never walked.
   * - [31:30]
     - 0, [31:30]
     - reserved
     -
   * - [35:32]
     - 1, [3:0]
     - size_mask
     - SIZE_MASK of the entry (0 for a valid PBCH entry).
   * - [39:36]
     - 1, [7:4]
     - size_detected
     - Per size position, its job was detected.
   * - [43:40]
     - 1, [11:8]
     - size_early
     - Per size position, its job terminated early.
   * - [47:44]
     - 1, [15:12]
     - size_dropped
     - Per size position, its job was dropped.
   * - [55:48]
     - 1, [23:16]
     - first_cce
     - FIRST_CCE of the entry.
   * - [58:56]
     - 1, [26:24]
     - al
     - AL code of the entry.
   * - [59]
     - 1, [27]
     - kind
     - KIND of the entry.
   * - [61:60]
     - 1, [29:28]
     - carrier
     - CARRIER of the entry.
   * - [63:62]
     - 1, [31:30]
     - prio
     - PRIO of the entry.
   * - [64]
     - 2, [0]
     - bad_al
     - Invalid reason.
   * - [65]
     - 2, [1]
     - empty_mask
     - Invalid reason.
   * - [66]
     - 2, [2]
     - size_range
     - Invalid reason.
   * - [67]
     - 2, [3]
     - k_above_e
     - Invalid reason.
   * - [68]
     - 2, [4]
     - cce_range
     - Invalid reason.
   * - [69]
     - 2, [5]
     - pbch_form
     - Invalid reason.
   * - [73:70]
     - 2, [9:6]
     - size_screened
     - Per size position, its job was screened.
   * - [127:74]
     - 2 [31:10] and 3
     - reserved
     -

The entry fields are copied from the entry as walked. A not-walked record
has all of them 0.

Interrupt
---------

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Bit
     - Cause
     - Set when
   * - 0
     - SLOT_DONE
     - A slot is done (see Slot end).
   * - 1
     - DESC_WRITTEN
     - A descriptor gets its write response, OKAY or error.
   * - 2
     - RING_OVERFLOW
     - A record is dropped at a full ring.
   * - 3
     - BUS_ERROR
     - A write response is SLVERR or DECERR.
   * - 4
     - STREAM_ERROR
     - A framing error or a strobe error is counted.
   * - 5
     - OVERRUN
     - A job is dropped (at a strobe, or because the job table is full), an
       entry gets a not-walked record, or a slot is lost.

A pending bit is set by its cause whether or not it is enabled. A read whose
setup cycle is four cycles after the cycle of the event sees the bit, and an
earlier read often does. The event is the handshake, strobe or write response
that causes the bit, except for five causes whose event is internal. A job
dropped at a strobe is dropped when the scan after the walk's drop pass reaches
it, one job a cycle. A full job table is found at the walk's request. An entry
gets a not-walked record when the scheduler hands the record to the result
writer. A record is dropped at a full ring when it reaches the head of the
result writer's queue. A slot is done when the result writer reaches its slot
end, behind the records queued before it. ``irq_o`` is high in exactly the
cycles in which some bit of IRQ_PENDING & IRQ_ENABLE is 1. Each pending bit can
stand for many events, so software finds the details in the rings and the
counters.

Counters
--------

The per-slot counters CNT_SLOT to CNT_MISSING, CNT_ESCALATED and CNT_SCREENED
are latched together, in one cycle, when a slot end is handed to the result
writer. They count the records and jobs of the slot named in CNT_SLOT.
CNT_ESCALATED counts the jobs whose second pass ran and whose result reached the
writer, so a job dropped in either pass is not counted, and it stays 0 with the
adaptive list disabled or left out. CNT_SCREENED counts the jobs that the pre-
screen retired and stays 0 for a slot whose turn found SCREEN_ENABLE clear.
CNT_JOBS counts only the jobs that an engine decoded, so a screened job is never
in it. An empty slot latches its number and zeros, and a closed slot latches its
count in CNT_DROPPED and zeros elsewhere. PBCH entries, their records and their
jobs are counted like all others, and a job named by both kinds counts once in
CNT_JOBS. Because the next slot can latch between two reads, software reads
CNT_SLOT before and after the others and reads again if it changed.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - APB write of a bank register in the strobe cycle
     - Lands in the shadow after the copy, belongs to the next commit.
   * - COMMIT write in the strobe cycle
     - The pending bit is sampled first, then set again for the next turn.
   * - APB write of CTRL, a threshold or a ring register in the cycle a unit
       samples it
     - The unit sees the old value, the new one from the next cycle.
   * - Two entries, or two sizes of one entry, naming one job
     - One decode. Each names the job in its own pending bit, one retire clears
       them all, and the descriptor names the lowest entry.
   * - A PBCH entry and a PDCCH entry with a 32-bit size at AL8 over the same
       CCEs
     - One decode with both flags. Each entry's record counts only the
       matches of its own kind.
   * - Two entries, of either kind, naming one screened job
     - The job retires once, after the walk has linked both, and both records
       show it in size_screened.
   * - Strobe while the pre-screen has verdicts in flight or screened jobs
       not yet retired
     - The verdicts in flight are discarded, no screened job retires from the
       strobe cycle on, and every job of the slot that has not retired is
       dropped exactly once.
   * - Retire and abort in the same cycle
     - The retire is applied normally and the job is not dropped.
   * - Engine handoff and abort in the same cycle
     - The handoff wins, and the job is reported in full.
   * - Abort during either pass of an escalated job
     - The job is dropped like any other, and nothing of its first pass is
       reported.
   * - Strobe during a turn
     - Ignored and counted as a strobe error.
   * - Strobe during a walk
     - The walk finishes in drop mode.
   * - Strobe before a slot's walk starts
     - The slot is closed and gets not-walked records.
   * - Strobe with four slots waiting
     - The new slot is lost.
   * - Commit while an older slot decodes
     - No effect on the older slot, whose jobs carry their own carrier data.
   * - Two packets for one CCE address in one slot
     - The last packet decides the LLRs and the valid bit.
   * - Descriptor and status rings written from one master
     - Order between the rings is free, but no status record goes before the
       write responses of its jobs' descriptors.
   * - Event and W1C of the same pending bit in one cycle
     - The bit stays set.
   * - Bus error and W1C of BUS_ERR_STATUS in one cycle
     - The bit stays set.
   * - RD_IDX write in the cycle the writer checks the ring
     - The check uses the old RD_IDX.
   * - Descriptors of several jobs at a descriptor ring that fills
     - Which descriptors are lost follows the order in which the jobs hand over
       their results, and that order is not fixed. Each descriptor is written or
       lost whole, ERR_DESC_OVF counts the lost ones, and lost_desc is set in the
       records of exactly those entries with a job that lost one of the
       entry's kind.
   * - Ring base or size written while records are in flight
     - A record in flight can use the old or the new values. Software changes
       them only while ENABLE is clear and no slot is pending.
   * - SCREEN_ENABLE written in the strobe cycle
     - The turn samples the old value, and the new one applies from the next
       turn.
   * - ET_ENABLE, AL_ENABLE or MARGIN_THRESH written during a job
     - A job uses the values of cycle F - 1, the cycle in which its engine
       takes the job, in both passes and for every match, so a write with
       access cycle t reaches the jobs with F >= t + 2 and no other (see Live
       registers).
   * - MSTOP_BOUNDS, MSTOP_TABLE, GATE_THRESH or SCREEN_THRESH written while
       CFG_IDLE is clear
     - PSLVERR, and nothing changes (see Metric-stop tables).
   * - ENABLE cleared while a slot decodes
     - The slot completes normally, and later strobes are ignored.

Reset
-----

There is one clock domain and one reset. ``rst_ni`` is asserted asynchronously
and released through a two-flop synchronizer, so the block leaves reset on the
second rising edge of ``clk_i`` after ``rst_ni`` rises. No port accepts a
transfer while the block is in reset: ``s_axis_tready_o``, ``apb_pready_o``,
``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_bready_o`` and ``irq_o`` are
all 0, and ``slot_strobe_i`` is ignored. ``s_axis_tready_o`` and
``apb_pready_o`` stay 0 in the first cycle after reset as well, so a beat
offered in that cycle is taken in the next one at the earliest, and an APB
access whose access phase falls in it gets one wait state. An APB access held
across reset completes in the second cycle after reset.

After reset, half 0 belongs to the ingest side and half 1 to the decode side,
both valid maps are clear, both banks are empty (count 0, every carrier field
0), no slot is waiting, the ring indices and all counters are 0, and every
register holds its reset value. The CCE store contents are not cleared, but no
address is valid.

A reset in mid-traffic abandons whatever is in progress. The stream restarts at
beat 0 of a packet, so the tail of a packet cut by reset is one framing error. A
write burst cut by reset is left unfinished on the bus, and its write response
would be unexpected, so the block must be reset together with its AXI4
interconnect path, or only while no burst is outstanding.
