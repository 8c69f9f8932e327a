.. Register map, included in the interface specification under "Control and interrupt".

Software sees the block as 4 KB of 32-bit registers behind the AXI4-Lite slave. The global page
at 0x000 identifies the block and shows global status, the interrupt summary and every stream's
sample count. Link k has its own page of 16 registers at 0x100 + 0x40 k, for k below the build's
link count (32 in the single build, 16 in the diversity build). A link's page holds its shadow
configuration, the active configuration, the start arguments, the command register, status,
statistics and its interrupt registers. The erasure page at 0x900 holds each link's active
erasure settings and erasure counters, which did not fit in the link's own page. The hop-set page
from 0xA00 holds one word per link in each of its arrays: the hop quality settings, the arm, the
start set, the active set and the proposal snapshot. The quality table is read through a window
in the global page.

A link's settings are written into its shadow set and take effect at the link's next apply point
(numerology section, hop boundary and apply point), so a change never lands in the middle of a
hop and never touches another link. For example, to switch link 3 to 16-QAM, software writes
CFG at 0x1C0 with bit 0 set. CFG_ACTIVE at 0x1C8 keeps showing QPSK until the hop sequencer
reaches link 3's next apply point, and every symbol of the new hop is demapped as 16-QAM.

Bus behaviour
~~~~~~~~~~~~~

Addresses are byte addresses, and bits 1:0 are ignored, so every access reads or writes a whole
register. AWPROT and ARPROT are ignored.

The write address and the write data may arrive in either order or in the same cycle. The slave
holds whichever comes first, and the write takes effect at the clock edge that completes the later
of the two handshakes. We call the cycle before that edge the write cycle. BVALID rises after the
write cycle, and AWREADY and WREADY stay low from the write cycle through the cycle of the B
handshake, so one write is outstanding at a time. The read address is registered at the AR
handshake, and the register is read in the cycle after it, which we call the read cycle. RVALID
rises after the read cycle, two cycles after the AR handshake, and ARREADY stays low from the AR
handshake through the cycle of the R handshake, so one read is outstanding at a time. Two kinds of
read take longer: a read of SCORE_DATA raises RVALID four cycles later than other reads, and a read
of PROPOSAL_LO or PROPOSAL_HI two cycles later. Reads have no side effects, except that a read of
PROPOSAL_LO captures the link's proposal snapshot and a read of PROPOSAL_HI releases it.

AWREADY, WREADY and ARREADY are low while rst_n is low and while init_busy is high (reset and
the context clear). An access presented during that time is accepted in the first cycle after
init_busy falls.

Bytes of a read-write register whose WSTRB bit is clear keep their value. The command and
interrupt status registers act on byte 0 only, and a write to them with WSTRB[0] clear does
nothing. A write with no strobes to a read-write register changes nothing and is answered OKAY.

Reserved bits read as zero, and writes to them are ignored. Every write to a read-only register
is answered with SLVERR, whatever its strobes, and changes nothing.

============================================================= ========== ========================
access                                                        response   effect
============================================================= ========== ========================
read or write of a mapped register, as its access type allows OKAY       as described
read of an unmapped address                                   SLVERR     RDATA is zero
write to an unmapped address                                  SLVERR     none
write to a read-only register                                 SLVERR     none
start command while the link's idle bit is clear              SLVERR     none
============================================================= ========== ========================

Unmapped addresses are the gaps of the global page, the pages of links beyond the build's link
count (0x500 to 0x8FF in the diversity build), the words of the erasure page that belong to
links beyond that count (0x940 to 0x97F and 0x9C0 to 0x9FF in the diversity build), the words
of the hop-set page that belong to links beyond that count, and 0xF80 to 0xFFF. A read of
SCORE_DATA while SCORE_SELECT names a frequency above 39 or a link beyond the build's link count
is also answered with SLVERR.

The access types are:

====== ==================================================================================
type   meaning
====== ==================================================================================
RW     read and write
RO     read only
WO     write only, reads return zero with OKAY
W1C    read, and a write of 1 to a bit clears it
====== ==================================================================================

Global page
~~~~~~~~~~~

============ ================ ====== ============ ===========================================
offset       name             access reset        content
============ ================ ====== ============ ===========================================
0x000        ID               RO     0x424C5852   block identifier, "BLXR" in ASCII
0x004        VERSION          RO     0x00010000   major version in 31:16, minor in 15:0
0x008        BUILD            RO     see below    links in 7:0, antennas per link in 9:8
0x00C        SCRATCH          RW     0x00000000   free for software
0x010        GLOBAL_STATUS    RO     0x00000001   bit 0 init_done, the context clear is over
0x014        IRQ_SUMMARY      RO     0x00000000   bit k is set while link k has an enabled
                                                  cause pending, bits of absent links zero
0x020        SCORE_SELECT     RW     0x00000000   link in 4:0, frequency in 13:8
0x024        SCORE_DATA       RO     0x80000000   the selected quality table entry: score in
                                                  15:0, hold count in 30:16, member in 31
0x080 + 4 s  SAMPLE_COUNT[s]  RO     0x00000000   accepted samples of stream s, s = 0 to 31
============ ================ ====== ============ ===========================================

BUILD reads 0x00000120 in the single build and 0x00000210 in the diversity build. GLOBAL_STATUS
always reads 1, because no read is accepted before the context clear ends. SAMPLE_COUNT[s] is
the 32-bit count that the numerology section defines, read as it stands in the read cycle. A
sample accepted in cycle a is included from read cycle a + 2.

Link page
~~~~~~~~~

The page of link k starts at 0x100 + 0x40 k. Offsets are within the page.

====== ============== ====== ============ ===================================================
offset name           access reset        content
====== ============== ====== ============ ===================================================
0x00   CFG            RW     0x00660420   shadow configuration, fields below
0x04   GAIN           RW     0x01000100   shadow digital gains
0x08   CFG_ACTIVE     RO     0x00660420   active configuration, same fields as CFG
0x0C   GAIN_ACTIVE    RO     0x01000100   active gains, same fields as GAIN
0x10   BOUNDARY_A     RW     0x00000000   start argument, first slot base of antenna A
0x14   BOUNDARY_B     RW     0x00000000   start argument, first slot base of antenna B
0x18   START_HOP      RW     0x00000000   start argument, hop counter in 15:0
0x1C   SEED           RW     0x00000000   start argument, hop generator seed
0x20   COMMAND        WO     \-           command in 1:0
0x24   STATUS         RO     see below    link status
0x28   SEARCH_COUNT   RO     0x00000000   search hits in 15:0, misses in 31:16
0x2C   EVENT_COUNT    RO     0x00000000   dropped symbols in 15:0, late retunes in 31:16
0x30   QUALITY        RO     0x00000000   pilot SNR in 15:0, EVM estimate in 31:16
0x34   IRQ_STATUS     W1C    0x00000000   interrupt causes, bits below
0x38   IRQ_ENABLE     RW     0x00000000   interrupt enables, same bits as IRQ_STATUS
0x3C   ERASE_CFG      RW     0x00000340   shadow erasure settings, fields below
====== ============== ====== ============ ===================================================

BOUNDARY_A and BOUNDARY_B are sample counts of the link's streams. In the single build only
BOUNDARY_A is used, and BOUNDARY_B can still be written and read.

CFG and CFG_ACTIVE:

====== =============== ======= ==============================================================
bits   field           reset   meaning
====== =============== ======= ==============================================================
0      mod16           0       1 for 16-QAM, 0 for QPSK
1      smooth_en       0       one-pole smoothing of the pilot estimates
6:4    smooth_shift    2       smoothing pole as a shift, see the estimator section
11:8   miss_limit      4       searches missed in a row before the link goes cold, 0 never
23:16  acq_threshold   0x66    search threshold, see the acquisition section
24     track_en        0       decision-directed channel tracking, see the channel tracking
                               section
30:28  track_shift     0       s, the averaging shift of the tracked channel, 1 to 7
====== =============== ======= ==============================================================

The two tracking fields take byte 3 of CFG and are laid out as byte 0 of ERASE_CFG, an enable in
the low bit and a shift from bit 4. The shift resets to 0, so that CFG reads after reset as it
did before the feature, and software writes a shift of 1 to 7 (3 is the usual one) in the same
write that sets track_en. A track_shift of 0 must not be used with track_en set, because the
tracked channel would then be replaced by each symbol's own decisions. With track_en clear the
shift has no effect, and the link behaves as without the feature.

GAIN and GAIN_ACTIVE hold unsigned Q4.8 gains, so 0x100 is a gain of 1.0:

====== =============== ======= ==============================================================
bits   field           reset   meaning
====== =============== ======= ==============================================================
11:0   gain_a          0x100   gain of antenna A, the link's only stream in the single build
27:16  gain_b          0x100   gain of antenna B
====== =============== ======= ==============================================================

COMMAND:

====== =============== =====================================================================
value  command         effect
====== =============== =====================================================================
0      none            no command is issued
1      start           taken only while the STATUS idle bit is set
2      stop            always taken
3      cold restart    always taken
====== =============== =====================================================================

STATUS shows the hop sequencer's status of the link, the lock state of tracking and the
scheduler's busy flag. It has no fixed reset value because it follows those units.

====== =============== ==============================================================
bits   field           meaning
====== =============== ==============================================================
0      idle            stopped with nothing in flight, a start is taken
1      running         the link follows its slot timing
2      locked          the last search hit and the link is not cold
3      cold            the acquisition mode is cold. A cold restart shows from the
                       apply point that takes it.
4      skew_error      the antenna streams drifted apart beyond the skew limit
5      trk_locked      tracking is locked
6      busy            the scheduler holds a window, search or job of the link
11:8   epoch           the link's command epoch
31:16  hop             the hop counter of the current hop
====== =============== ==============================================================

ERASE_CFG and ERASE_ACTIVE hold the LLR erasure settings of the equalizer section:

====== ================= ======= ============================================================
bits   field             reset   meaning
====== ================= ======= ============================================================
0      erase_en          0       bin and burst erasure on
6:4    erase_bin_shift   4       t, a bin is erased when its error exceeds T = 2^t times its
                                 expected level
10:8   erase_burst_shift 3       b, a symbol is a burst when its null power exceeds 2^b times
                                 the noise estimate
====== ================= ======= ============================================================

With erase_en clear the two shifts have no effect, and the link behaves as without the feature.

IRQ_STATUS and IRQ_ENABLE:

====== =============== ==============================================================
bit    cause           set by
====== =============== ==============================================================
0      search_miss     a search of the link missed
1      went_cold       the link went back to cold acquisition after missed searches
2      dropped         a symbol of the link was dropped, or lost in the FFT feed
3      retune_late     a retune request of the link was not accepted in time
4      skew_error      the link's antenna streams drifted apart beyond the skew limit
5      burst           a symbol of the link was judged a burst and erased whole
6      set_refused     an arm of the link was refused, or a start set was too small
7      proposal_change a hop end of the link changed its proposal
====== =============== ==============================================================

The counters are 16 bits wide, stop at 0xFFFF and clear with a taken start. The counters, the
SNR and the EVM estimate are defined in the link statistics section.

Erasure page
~~~~~~~~~~~~

The erasure page holds one word per link in each of two arrays. Entry k exists for k below the
build's link count.

============ ================= ====== ============ ==========================================
offset       name              access reset        content
============ ================= ====== ============ ==========================================
0x900 + 4 k  ERASE_ACTIVE[k]   RO     0x00000340   active erasure settings of link k, same
                                                   fields as ERASE_CFG
0x980 + 4 k  ERASE_COUNT[k]    RO     0x00000000   erased bins of link k in 15:0, burst
                                                   symbols in 31:16
============ ================= ====== ============ ==========================================

The erased bin count adds the bins that the bin test erased in each job of the link. The bins of
a burst symbol are not added to it, because the burst count already says that all 20 were
erased. For example, a link with 3 bins erased in one symbol, then a burst symbol, reads
0x00010003. Both counters behave as the link page's counters do.

Hop-set page
~~~~~~~~~~~~

The hop-set page holds one word per link in each array, and entry k exists for k below the
build's link count. The sets are 40 bits, one per frequency index, and bit i set puts frequency i
in the set. The hop-set blacklisting section of the specification describes the quality table,
the rule that its settings steer, and the rules of the arm and the start set.

============ ================== ====== ============ =============================================
offset       name               access reset        content
============ ================== ====== ============ =============================================
0xA00 + 4 k  HOPSET_CFG[k]      RW     0x0E100050   shadow quality settings, fields below
0xA80 + 4 k  HOPSET_LEVEL[k]    RW     0x40008000   shadow bad_level in 15:0, good_level in
                                                    31:16
0xB00 + 4 k  HOPSET_RETURN[k]   RW     0x20005000   shadow margin in 15:0, return_score in 31:16
0xB80 + 4 k  NEXT_SET_LO[k]     RW     0xFFFFFFFF   set to arm, bits 31:0
0xC00 + 4 k  NEXT_SET_ARM[k]    RW     0x000000FF   set to arm, bits 39:32 in 7:0, and its
                                                    instant in 31:16. A write arms.
0xC80 + 4 k  START_SET_LO[k]    RW     0xFFFFFFFF   set loaded by a start, bits 31:0
0xD00 + 4 k  START_SET_HI[k]    RW     0x000000FF   set loaded by a start, bits 39:32 in 7:0
0xD80 + 4 k  ACTIVE_SET_LO[k]   RO     0xFFFFFFFF   active set, bits 31:0
0xE00 + 4 k  ACTIVE_SET_HI[k]   RO     0x000028FF   active set status, fields below
0xE80 + 4 k  PROPOSAL_LO[k]     RO     0xFFFFFFFF   proposal bits 31:0, captures the high word
0xF00 + 4 k  PROPOSAL_HI[k]     RO     0x000028FF   proposal bits 39:32 in 7:0, size in 13:8,
                                                    change count in 31:16
============ ================== ====== ============ =============================================

HOPSET_CFG:

====== =============== ======= ==============================================================
bits   field           reset   meaning
====== =============== ======= ==============================================================
0      quality_en      0       book hops and step the pointer
7:4    score_shift     5       k, the pole of the score as a shift
15:8   floor_level     0       a missed search is quiet below floor_level x 2^12 of energy
30:16  hold_time       0x0E10  visits of the pointer before a frequency returns, 0 never
====== =============== ======= ==============================================================

ACTIVE_SET_HI:

====== =============== ======= ==============================================================
bits   field           reset   meaning
====== =============== ======= ==============================================================
7:0    set_hi          0xFF    active set, bits 39:32
13:8   size            40      frequencies in the active set
16     armed           0       a change waits for its instant
18:17  refusal         0       code of the last refusal, cleared by an accepted arm
====== =============== ======= ==============================================================

HOPSET_CFG, HOPSET_LEVEL and HOPSET_RETURN are shadow settings like CFG. At the link's apply
point they are copied, with the active set the new hop is drawn from, into the hop's own slot,
and the search, the table update at the hop's end and nothing else use that copy. They have no
active view. With quality_en clear the table is not written and the link's proposal stays as it
is.

A read of SCORE_DATA reads the quality table entry of the link and frequency in SCORE_SELECT.
For example, software writes 0x00000C03 to SCORE_SELECT and reads SCORE_DATA to see the entry of
link 3 and frequency 12. A read of PROPOSAL_LO[k] returns bits 31:0 of link k's proposal and
captures the high word of the same cycle. The next read of PROPOSAL_HI[k] returns that capture
and releases it, so the two words always form one snapshot. Without a capture PROPOSAL_HI[k]
shows the live high word. The table is cleared in the 1,280 cycles after reset, when SCORE_DATA
reads the reset entry, and a start, stop or cold restart leaves it alone.

A write to NEXT_SET_ARM with at least one strobe set arms the set made of NEXT_SET_LO and the
written word, as the write leaves them. To change link 5 to the 30 lowest frequencies at hop
0x1234, software writes 0x3FFFFFFF to NEXT_SET_LO[5] at 0xB94 and 0x12340000 to NEXT_SET_ARM[5]
at 0xC14, and then reads ACTIVE_SET_HI[5] at 0xE14, which shows the armed bit with refusal 0. A
start loads the active set from START_SET_LO and START_SET_HI as they stand in the start's write
cycle.

The refusal codes are 1 for an armed set of fewer than 20 frequencies, 2 for an instant that is
not 2 to 2^15 - 1 hops ahead of the link's hop counter, and 3 for a start set of fewer than 20
frequencies, in which case the start loads all 40. Every refusal also sets the set_refused cause.

Writes take effect as follows:

=========================== ==============================================================
register                    takes effect
=========================== ==============================================================
SCRATCH                     at the end of the write cycle
IRQ_ENABLE                  at the end of the write cycle, and irq follows two cycles later
CFG, GAIN, ERASE_CFG,       at the link's next apply point, as described below. A start
HOPSET_CFG, HOPSET_LEVEL,   applies the shadow settings as they stand after its write cycle,
HOPSET_RETURN               and a later write reaches the first apply point.
BOUNDARY_A/B, START_HOP,    only when a start is written, with the values they hold in that
SEED                        start's write cycle
COMMAND                     one command pulse in the cycle after the write cycle
NEXT_SET_LO, START_SET_LO,  at the end of the write cycle, and they act only through an
START_SET_HI                arm or a start
NEXT_SET_ARM                an arm whose arm cycle is the cycle after the write cycle, and
                            whose outcome ACTIVE_SET_HI shows from the read cycle three cycles
                            after the write cycle and IRQ_STATUS from four cycles after it
IRQ_STATUS                  the written bits clear at the end of the write cycle
=========================== ==============================================================

Shadow and active configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The shadow set of a link is made of CFG, GAIN and ERASE_CFG, and the active set is shown in
CFG_ACTIVE, GAIN_ACTIVE and ERASE_ACTIVE[k]. The active set of link k is loaded from its shadow set
in the cycle that hop_regs_apply[k] is high, and the hop sequencer records the same values for the
new hop. Nothing else changes the active set. Both copies take the shadow values as they stood
before that cycle, so a CFG, GAIN or ERASE_CFG write whose write cycle is the apply cycle is stored
in the shadow set and reaches the active set only at the following apply point. A write one cycle
earlier is applied at once. STATUS, ACTIVE_SET_LO and ACTIVE_SET_HI show an apply point from the
read cycle five cycles after its apply sample is accepted, and CFG_ACTIVE, GAIN_ACTIVE and
ERASE_ACTIVE from six cycles after it. Every symbol of a hop is equalized with the erasure settings
of its own hop, also when it is still in the datapath after the next apply point.

Commands
~~~~~~~~

A write of start, stop or cold restart to COMMAND produces one regs_hop_cmd_valid pulse in the
cycle after the write cycle. It carries the link, the command and the link's BOUNDARY_A,
BOUNDARY_B, START_HOP and SEED as they stand in the write cycle. The hop sequencer advances the
link's epoch, and STATUS shows it.

A start is taken only while the idle bit of STATUS is set, and is answered with SLVERR and
ignored otherwise. After a taken start the idle bit reads 0 until the hop sequencer has shown
the link as not idle, or until a stop is written, so a second start can never slip in behind
the first. A taken start also clears the link's counters, SNR and EVM
estimate at the write cycle. Interrupt status and enables are kept.

Stop and cold restart are taken in any state, also while a search or a job of the link is in
flight. The work in flight completes as the hop sequencer section describes.

Interrupts
~~~~~~~~~~

A cause sets its IRQ_STATUS bit at the clock edge that ends the cycle in which the cause is
reported, and the bit stays set until software writes 1 to it. IRQ_SUMMARY bit k is set when some
bit is set in both IRQ_STATUS and IRQ_ENABLE of link k. The irq output is the OR of every
IRQ_SUMMARY bit, registered, so it follows IRQ_SUMMARY one cycle later. For example, a late retune
reported in cycle n sets IRQ_STATUS bit 3 in cycle n + 1, and with that bit enabled irq is high from
cycle n + 2. Clearing the last enabled cause, or its enable bit, takes irq low in the same way, two
cycles after the write cycle.

Where requests meet
~~~~~~~~~~~~~~~~~~~

=============================================================== ===================================
case                                                            outcome
=============================================================== ===================================
CFG, GAIN or ERASE_CFG write cycle is the link's apply cycle    stored in the shadow set, applied
                                                                at the following apply point
command while a search or a job of the link is in flight        taken, the work in flight completes
SCORE_DATA read meets a table update of the same entry          as the Score reads subsection of
                                                                the hop-set blacklisting section
                                                                states
table update between the reads of PROPOSAL_LO and PROPOSAL_HI   the two words show the proposal as
                                                                it stood at the PROPOSAL_LO read
start while the idle bit is clear                               SLVERR, no effect
W1C write cycle is the cycle a cause sets the same bit          the bit stays set
read cycle is the cycle a counter increments                    the value before the increment,
                                                                and the increment is kept
start write cycle is the cycle a counter increments             the counter reads zero afterwards
NEXT_SET_ARM write cycle two cycles before the link's apply     judged against the new hop counter
cycle, or later
NEXT_SET_ARM write cycle three or more cycles before the apply  judged against the old hop counter
cycle
write cycle is the read cycle                                   the read returns the value from
                                                                before the write
write and AR handshakes in the same cycle                       the read returns the value written
=============================================================== ===================================
