Hop-set blacklisting
====================

A wireless LAN or another system near the stage can hold some of the 40 frequencies for minutes.
With blacklisting, every link scores the quality of each frequency it visits, the block proposes
a hop set without the bad ones, and software carries the proposal to the body pack over its own
control path. Both ends then change to the new set at a hop number they have agreed, and from that
hop on the link draws its frequencies from the set instead of from all 40.

Two sub-units do the work. blx_hop_quality keeps the table of scores, hold counts and proposed
bits for every link and frequency, and updates it once per hop after the hop's last packet.
blx_hop_set_select turns a draw of the hop generator and a set into a frequency index, and the
timebase uses it for every hop of every link. Both are connected to the block with their
registers: the quality table with HOPSET, SCORE and PROPOSAL and the proposal_change cause, and
the active set, the arm and the start set with NEXT_SET, START_SET and ACTIVE_SET and the
set_refused cause. With every register at its reset value the block's LLRs, retune requests and
register reads are those of the release.

Frequency from a set
--------------------

A set is 40 bits, one per frequency index, and bit i set means that frequency i is in it. N is
the number of frequencies in the set. The hop generator of the numerology section is unchanged,
and for each hop the link takes the rank

   r = (g[31:16] x N) >> 16

from the generator state g after its step. r lies between 0 and N - 1. The hop's frequency is the
set's member of rank r, counting from 0 at the lowest frequency index in the set. For example,
with the set {3, 7, 8, 20, ...} the member of rank 0 is 3 and the member of rank 2 is 8.

With all 40 frequencies in the set the member of rank r is r itself, and r is then
(g[31:16] x 40) >> 16, which is exactly the release's frequency. A link whose set never changes
therefore hops as in the release.

An active set always holds 20 to 40 frequencies (the arm rules below refuse a smaller one), so
every draw finds a member. The rank is uniform over the set to within one part in 2^16 / N, as the
release's frequency is over the 40.

Hop quality
-----------

Badness of a hop
~~~~~~~~~~~~~~~~

A hop ends for the quality table when its last packet, processed or dropped, has been written
into the output FIFO, or when its slot is reclaimed at the apply point two hops later, whichever
comes first, and it ends only once (Hop end below). The link's hop badness b is then formed from
the hop's own results. The inputs reach blx_hop_quality in the hop's end descriptor, gathered per
link over the hop:

================ ===== ==================================================================
field            bits  meaning
================ ===== ==================================================================
err_sum          20    sum of demap_stats_err over the hop's equalized data symbols that
                       were not bursts
clean_count      4     number of those symbols, 0 to 14
burst_count      4     equalized data symbols of the hop judged bursts, 0 to 14
acq_miss         1     the hop's search missed
quiet            1     the missed search's window energy was at the noise floor
warm             1     the hop's search was a warm search
================ ===== ==================================================================

demap_stats_err is the per-symbol decision error of the output section (unsigned, Q4.12 over 20
bins, at most 65,535), the same value that the EVM estimate of link statistics filters. Dropped
symbols are not equalized and appear in neither count. clean_count plus burst_count never exceeds
14.

Every burst symbol counts at the ceiling C = 65,535, the largest value the error can take. With n = clean_count + burst_count and S = err_sum + C x burst_count, the
mean is taken with a constant reciprocal instead of a divide:

   R[n] = ceil(2^20 / n), n = 1 to 14
   b = (S x R[n]) >> 20

================ ========= ========= ========= ========= ========= ========= =========
n                1         2         3         4         5         6         7
R[n]             1048576   524288    349526    262144    209716    174763    149797
================ ========= ========= ========= ========= ========= ========= =========

================ ========= ========= ========= ========= ========= ========= =========
n                8         9         10        11        12        13        14
R[n]             131072    116509    104858    95326     87382     80660     74899
================ ========= ========= ========= ========= ========= ========= =========

b never exceeds 65,535, and a hop whose symbols all have the error e gets b = e exactly. For other
sums b is floor(S / n) or one more (for example n = 5 and S = 262,144 give 52,429 where
floor(S / n) is 52,428). The model must use the formula, not a division.

A hop is booked, that is, it moves its frequency's score, when all of the following hold:

* the quality update is enabled in the hop's settings,
* the hop's frequency is in the hop's own set (always true for a hop of the timebase),
* the hop was warm, and
* either its search missed and the miss was not quiet, in which case b = C, or its search hit and
  n is at least 1, in which case b is the mean above.

A hop that is not booked leaves its frequency's entry unchanged. A missed search counts the whole
hop at the ceiling whatever its symbols gave. A cold hop is never booked, because a link in cold
acquisition has no reliable timing to judge a frequency by. A miss is quiet when the search's
window energy E (acquisition section, threshold) is below floor_level x 2^12, where floor_level is
the link's setting. With floor_level at its reset value of 0 no miss is quiet, and a link whose
body pack is switched off books the frequencies of its warm hops at the ceiling. It normally turns
cold after miss_limit misses and books nothing more, and where it stays warm (miss_limit 0) the
margin of the proposal rule has to keep its frequencies in the proposal, as described below.

Table and link state
~~~~~~~~~~~~~~~~~~~~

The table holds one 32-bit entry per link and frequency, 32 x 40 = 1,280 entries, at address
40 x link + frequency in a one-read one-write RAM behind blx_ram_1r1w. At 40,960 bits it goes to
the register-file macros when the build asks for them (shared-blocks section).

======== ====== ============ ============================================================
bits     field  reset        meaning
======== ====== ============ ============================================================
15:0     score  0            s, unsigned, the scale of b
30:16    hold   0            hold count, in visits of the link's pointer (40 hops each)
31       member 1            the frequency is in the link's proposal
======== ====== ============ ============================================================

Each link also keeps, in flops:

=================== ====== ========= ===========================================================
state               bits   reset     meaning
=================== ====== ========= ===========================================================
proposal            40     all ones  copy of the entries' member bits, read by software
size                6      40        number of frequencies in the proposal, 20 to 40
score sum           22     0         sum of the scores of the frequencies in the proposal
pointer             6      0         frequency that the next hop end visits, 0 to 39
change count        16     0         hop ends that changed the proposal, wrapping
=================== ====== ========= ===========================================================

The mean in-set score of the proposal rule is the score sum divided by the size. We keep the mean
over the proposal rather than over the active set, so the sum changes only in an update of one of
its own entries and never needs a pass over the table. A switch of the active set leaves the sum
alone, and in normal use software arms the proposal, so the two sets agree.

After reset the unit writes the reset entry into all 1,280 words, one per cycle. quality_busy is
high while rst_n is low and for the 1,280 cycles after its release, and no hop end is taken
while it is high. The per-link state is reset with rst_n. Nothing else clears the table, and a
start, stop or cold restart of a link keeps its scores, proposal and counts. The table has rows
for 32 links in both builds, and in the diversity build the rows of links 16 to 31 stay at their
reset values.

One update
~~~~~~~~~~

A hop end of link L on frequency f carries the hop's settings. Its update runs the steps below in
this order, each step seeing the results of the ones before. Here s, hold and member are the
fields of an entry, SUM, SIZE and P are the link's score sum, size and pointer, and >>> is an
arithmetic shift of the signed 17-bit difference, rounding towards minus infinity.

1. Measurement, only when the hop is booked. With s and member from entry f:

   * s' = s + ((b - s) >>> k). The result always lies between b and s.
   * With member set, the frequency leaves the proposal when s' > bad_level,
     s' x SIZE > SUM + margin x SIZE, and SIZE > 20. The products are exact (22 bits), and the
     second test says that s' exceeds the mean by more than the margin. Leaving clears member and
     loads hold with hold_time.
   * With member clear, the frequency rejoins the proposal when s' < good_level, which sets member
     and clears hold.
   * SUM moves by the frequency's new contribution less its old one, where a frequency's
     contribution is its score while member is set and 0 otherwise. SIZE moves by the change of
     member.
   * Entry f is written with s', member and hold.

2. Pointer step, always when the quality update is enabled. With entry P, which is entry f as
   step 1 left it when P = f:

   * When member is clear, hold is not 0, and the frequency did not leave the proposal in step 1 of
     this same update, hold steps down by one.
   * When it reaches 0 that way, the frequency returns: s is set to return_score, member is set, SUM
     grows by return_score, and SIZE by one.
   * P becomes P + 1, or 0 after 39.

3. When the proposal differs from the one before the update, the change count steps by one (it
   wraps at 2^16), and the unit raises quality_change_valid for the link.

With the quality update disabled in the hop's settings the update changes nothing, and the pointer
stays where it is. A hold count loaded with 0 never steps, so a hold_time of 0 keeps a frequency
out of the proposal until a measurement brings its score below good_level. A frequency out of the
proposal that is still in the active set (software has not yet armed the proposal) is measured as
usual and can rejoin by its score.

The pointer visits every frequency once in 40 of the link's hop ends, whatever the size of the
set. A frequency that leaves the proposal with hold_time H therefore returns at the H-th visit of
the pointer after the update that took it out, which is 40 (H - 1) + 1 to 40 H hop ends later.
The return score should lie below good_level, so that the frequency stays in the proposal and is
measured on its next visits. The unit does not enforce it.

The floor of 20 is never broken: only step 1 takes a frequency out, one at most per update, and
only while SIZE is above 20.

For example, take a link with all 40 frequencies in the proposal, every score at 1,000 (SUM =
40,000), k = 3, bad_level 0x8000, margin 0x2000 and hold_time 2, which are short settings for the
example and not the reset values. A WLAN covers frequency 12, and every hop on it misses its
search loudly. Booking b = 65,535 takes the score to 9,066, 16,124, 22,300, 27,704 and 32,432,
and the sixth booked hop gives 36,569, above bad_level. The mean is
then (40,000 - 1,000 + 32,432) / 40 = 1,785.8, so 36,569 exceeds it by more than the margin and
frequency 12 leaves the proposal with hold 2. The second pointer visit after that sets its score
to return_score and brings it back.

The margin and k decide whether a link that is bad everywhere proposes anything out. Its scores
climb together, but not in step: a frequency that happened to be visited more often than the
others leads the mean by one or more filter steps of (b - s) >> k, and the margin has to cover
that lead rather than any final level. scripts/hopset_rule_runs.py plays the rule of this section
on one link, with each hop's frequency drawn from all 40 and its badness drawn from a scenario
(about 1,000 on clean frequencies, and on a hit frequency the ceiling on 60% of its hops and about
40,000 on the others). It prints the most frequencies out of the proposal at any time in a run,
over 30 seeds:

=================== ============ ============ ============= ============= ==============
k, margin, hops     all at 45k   body pack    2 hit         10 hit        20 hit
                                 off
=================== ============ ============ ============= ============= ==============
3, 0x2000, 1,000    1 to 20      20           2             10            20
5, 0x5000, 1,000    0            0            0 to 2        0 to 5        0 to 9
5, 0x5000, 6,000    0            0            2             10            20
=================== ============ ============ ============= ============= ==============

With k = 3 and a margin of 0x2000 a link at a uniform 45,000 proposes up to 20 frequencies out. We
therefore take k = 5 and a margin of 0x5000 as reset values. With them no run of a uniformly bad
link (35,000, 45,000 or 60,000) or of a body pack switched off proposed a frequency out, and an
interferer on 2, 10 or 20 frequencies had all of them out within 6,000 hops (2.5 s), though not
always within 1,000. These runs draw the badness and do not prove the rule for every channel, and
they were not made on the RTL, whose rule the unit test compares with the model.

Timing and rates
~~~~~~~~~~~~~~~~

A hop end taken in cycle a (hop_end_valid and hop_end_ready both high) reads entry f in that
cycle and entry P in cycle a + 1. With quality_en set, entry f is written in cycle a + 7 when the
hop is booked and P is not f, and entry P is always written in cycle a + 8, also when neither
step changed it. When P = f that one write carries the result of both steps. With quality_en clear
nothing is written. The link's proposal, size, score sum, pointer and change count show the
update from cycle a + 9, and quality_done_valid (with quality_change_valid when the proposal
changed) is high in cycle a + 9 for one cycle, for every hop end taken.

hop_end_ready is low during reset and the table clear, in the cycle after a hop end is taken, and
in a cycle in which a score read is waiting. Hop ends of different links are therefore taken one
every two cycles, and a score read delays the next one by at most one cycle. The register file
holds one read outstanding and a read takes at least three cycles, so hop ends are taken at no
fewer than one per three cycles. No hop end is lost, because the sender holds hop_end_valid
until it is taken. Two hop ends of the same link must be at least 16 cycles apart, which is far
below the 160,000 cycles of a hop, and the checker asserts it. The pipeline itself needs 9.

Score reads
~~~~~~~~~~~

Software reads one entry at a time through a window of the register map. A request on
score_read_valid in cycle t returns the entry of score_read_link and score_read_freq on
score_read_data in cycle t + 4, with score_read_data_valid high. The RAM read is made in cycle t,
t + 1 or t + 2, the first of them in which the hop-end pipeline does not use the read port.

Score reads must be at least three cycles apart, as the register file's reads are.

The read returns the entry as the table holds it in the cycle of its RAM read. An update whose
write comes later is not seen, and an update written in an earlier cycle or in that same cycle is
seen, because a write to the entry being read is forwarded. Every entry is written at most once
per update, so a read never sees half an update. Note that entry f is written in cycle a + 7 and
the link's proposal and counts change only from a + 9, so a read of entry f made in cycle a + 7
or a + 8 shows a member bit that the proposal does not show yet. During the table clear a read
returns the reset entry.

Proposal snapshot
~~~~~~~~~~~~~~~~~

Software reads the 40-bit proposal, its size and its change count in two words. A request on
snap_read_valid in cycle t returns the word on snap_read_data in cycle t + 2, where it stays until
the next result:

============== ==============================================================================
word           content
============== ==============================================================================
low (0)        proposal bits 31:0 as they stand in cycle t. The unit also captures bits 39:32,
               the size and the change count of the same cycle and holds them for the link.
high (1)       bits 39:32 in 7:0, the size in 13:8 and the change count in 31:16, from the
               capture when one is held, and as they stand in cycle t otherwise. The read
               releases the capture.
============== ==============================================================================

Reading the low word and then the high word therefore always gives one consistent snapshot, even
when updates change the proposal between the two reads. A second read of the low word replaces
the capture. Each link has its own capture, so reads of different links may interleave. The
captures are kept by blx_hop_snapshot, a sub-module of blx_hop_quality, in a 32-word RAM behind
blx_ram_1r1w, which the high word reads in cycle t, and the data is registered once more before
it leaves.

Set select
----------

blx_hop_set_select takes one request per cycle and never stalls. Its result comes exactly five
cycles after its request, so a unit shared by the 32 links serves each of them once per hop with
room to spare. Inside, the prefix count over the 40 bits is split into five groups of eight. The
inputs are registered, and then the multiply with the group counts, the groups' running bases, the
group that holds rank r, and the member inside that group take one stage each.

Ports
-----

The types and constants of both sub-units are in the package blx_hopset_pkg (rtl/hop), whose
field names are those of this section. The builds read every hop file through rtl/hop/hop.f.
The shorter list rtl/hop/hopset.f reads only the package, the hop-set sub-units and their
checkers, for the unit benches and for linting the sub-units alone.

blx_hop_set_select
~~~~~~~~~~~~~~~~~~

The parameter TAG_W (default 5) sets the width of a tag that travels with the request, such as a
link number.

=============== ===== ======== =====================================================
port            dir   bits     meaning
=============== ===== ======== =====================================================
clk, rst_n      in    1        clock, active-low asynchronous reset
in_valid        in    1        request
in_draw         in    16       g[31:16] of the hop's generator state
in_set          in    40       the set in force for the hop
in_size         in    6        N, the number of bits set in in_set, 1 to 40
in_tag          in    TAG_W    returned with the result
out_valid       out   1        in_valid five cycles earlier
out_rank        out   6        r
out_freq        out   6        the set's member of rank r
out_tag         out   TAG_W    in_tag of the request
=============== ===== ======== =====================================================

in_size must equal the number of bits in in_set and must not be 0, and the checker asserts both.

blx_hop_quality
~~~~~~~~~~~~~~~

=================================== ===== ========== ===================================================
port                                dir   bits       meaning
=================================== ===== ========== ===================================================
clk, rst_n                          in    1          clock, active-low asynchronous reset
quality_busy                        out   1          table clear running
hop_end_valid                       in    1          a hop has ended, held until taken
hop_end_ready                       out   1          the hop end is taken in this cycle
hop_end                             in    166        blx_hop_end_t, below
score_read_valid                    in    1          score read request
score_read_link, score_read_freq    in    5, 6       entry to read, frequency below 40
score_read_data_valid               out   1          score_read_data holds a read's result
score_read_data                     out   32         the entry, fields as in the table
snap_read_valid                     in    1          proposal read request
snap_read_link                      in    5          link to read
snap_read_high                      in    1          1 for the high word, 0 for the low
snap_read_data                      out   32         the word, two cycles after the request
quality_done_valid                  out   1          a hop end's update is complete
quality_done_link                   out   5          its link
quality_change_valid                out   1          the update changed the link's proposal
quality_change_link                 out   5          its link
=================================== ===== ========== ===================================================

blx_hop_end_t holds, from its most significant field down: link (5), freq (6), set (40), the
settings blx_hop_quality_cfg_t (below, 1 + 4 + 16 + 16 + 16 + 15 + 16 = 84 bits) and the badness
inputs err_sum (20), clean_count (4), burst_count (4), acq_miss, quiet and warm. The settings are
those in force for the hop, as the hop's descriptor carries them.

=============== ===== ===================================================================
setting         bits  meaning
=============== ===== ===================================================================
quality_en      1     book hops and step the pointer
score_shift     4     k, the pole of the score as a shift, 0 to 15
bad_level       16    a frequency in the proposal may leave above it
good_level      16    a frequency out of the proposal rejoins below it
margin          16    the score must exceed the link's mean by more than this to leave
hold_time       15    visits of the pointer before a frequency returns, 0 never
return_score    16    score given to a returning frequency
=============== ===== ===================================================================

floor_level is not in the descriptor, because the search compares the window energy with it and
only the quiet bit reaches the table.

Connection to the block
-----------------------

Both sides are built and connected. The timebase draws every hop from the set in force for it,
and asks the set select for the next hop's frequency during the current hop, from the generator
state after its next step, as Active set, arming and start describes. The quality side books
each hop with that same set.

Hop settings
~~~~~~~~~~~~

HOPSET_CFG, HOPSET_LEVEL and HOPSET_RETURN are shadow settings. In the cycle in which
hop_regs_apply[k] is high the register file copies them, with the link's active set, into one of
two hop slots of the link, chosen by the parity of the new hop counter. The active set comes from
the hop sequencer (hop_regs_set_status[k].active), which already holds the new hop's set in that
cycle, also at the apply point where an armed set becomes active. A start loads the slot of its
first hop in the same way, with the start set as the hop sequencer took it. The register file tells
a start from an apply point by hop_regs_start[k], which the hop sequencer raises only with a
start's strobe. An apply point made just after a stop, when the link's running bit has already
fallen, is therefore loaded as an apply point, and the hop it ends stays open for its last errors
and its end. The slot then holds the settings, the set, the hop's search outcome and its badness
inputs until the same parity comes round again two apply points later, and a hop that has not ended
by then ends at that reclaim. A hop end reads the slot of its own hop, so it sees the settings in
force for that hop even when the next hop's apply point came first, which is the normal case under
load. Nothing in the table moves at an apply point, except that a hop ending at a reclaim goes to
the table from there.

Badness inputs
~~~~~~~~~~~~~~

The slot of a hop is cleared at its apply point and then filled as follows:

* The search result of the hop (pool_result with the hop's parity) gives freq, warm (the grant's
  cold bit clear), acq_miss (no hit) and quiet. A hop with no search result, which only a forced
  miss of the timebase leaves, is handed on as cold and is never booked.
* Each equalized data symbol of the hop adds its demap_stats_err to err_sum and steps clean_count,
  or steps burst_count instead when the equalizer judged the symbol a burst. The demapper reports
  the hop parity with each error, and the equalizer's burst verdicts are matched to the errors in
  job order, since both leave the datapath in the order in which the jobs were admitted.
* Dropped symbols add nothing. A symbol that the FFT feed lost is written as a dropped symbol,
  and neither its decision error nor its burst verdict is sent, so it adds nothing either.

Errors that arrive after the hop ended at a reclaim are dropped (Hop end).

The quiet bit is formed by the search engine when it assembles its result. The pool takes the
floor_level of the granted link and hop parity with the grant, and the engine sets quiet when the
window energy E of the Threshold subsection of the acquisition section is below
floor_level x 2^12. With floor_level 0 quiet is never set, so a search result is that of the
release.

Hop end
~~~~~~~

A link's packets leave the demapper in symbol order, so the packet of data symbol 13 is the last
of its hop. When the demapper writes the last beat of that packet into the output FIFO, or writes
it as a dropped symbol, it raises the hop end for the link and the hop's parity. The hop end is
held for two cycles, so that the decision error of symbol 13 has been added, and then waits per
link until blx_hop_quality takes it. Pending hop ends of different links are served in rotating
order, and the table takes at most one every two cycles, so a hop end waits behind at most 31
others.

An output stall can hold a hop's last packet back for any time while the link's apply points go
on. The apply point of hop h + 2 reclaims the slot of hop h, and when hop h has not ended by
then it ends there, from the slot as it stands, and the demapper's hop end is skipped when it
comes. At the rated input the hop's badness inputs are complete long before the reclaim, which
comes 640 samples or about 41,000 cycles after its last window closed. An admitted job holds its
output FIFO credits and leaves within the 1,500 cycles of the interface's latency, and a window
that is not admitted soon after it closes is overwritten and leaves as a dropped symbol, which
adds nothing. The descriptor then
waits in a register of the link until the table takes it.

For example, take LLR TREADY held low from data symbol 10 of hop h until hop h + 3. The output
FIFO then holds symbols 10 to 13 of hop h and 0 to 11 of hop h + 1. Hop h ends as usual when its
symbol 13 is written. Hop h + 1 ends at the apply point of hop h + 3 with the errors of its
symbols 0 to 11, and its hop end, which comes after its symbols 12 and 13 have left as dropped
symbols, is skipped. Hop h + 2 ends after its 14 dropped symbols, before the apply point of hop
h + 4, with its own search outcome and no equalized symbol.

The demapper reports only the parity of a hop, so a skipped end cannot be told from the end of
hop h + 2 by its parity. The gather instead counts, per link, the hops ended at a reclaim whose
hop end has not come yet. A link's hop ends and errors arrive in its hop order, and a hop ended at
a reclaim is older than every hop still in a slot. While the count is above zero, the link's next
hop end therefore belongs to the oldest of them, and it is skipped and steps the count down, and
every error of the link belongs to one of them and is dropped. Above the rated input an admitted
job can finish after its hop ended at the reclaim. Its error is then left out of that hop's
badness and is never added to another hop. The count is 23 bits wide, enough for the hops of
2^32 samples at 639 samples per hop, so it cannot wrap before the link's sample count does.

A hop whose symbol 13 never closes (the link was stopped or halted by a skew error during the
hop) raises no hop end and never ends for the table. A hop ends at a reclaim only when its next
apply point has come, which closes all of its windows, and a start aborts the hop still open in
the link's other slot. A hop whose windows all closed before a stop has its hop end before the
link becomes idle, and so before the next start. When that end still waits for the table as the
start loads the same slot, the descriptor moves to the link's register first and keeps its place.

A link's hop ends are taken in its hop order, the one in the link's register first, so the
scores, the proposal and its count are the same for a link alone and beside 31 loaded
neighbours. An end at a reclaim and the next hop's end can come a few cycles apart, so the
gather holds a link's next hop end back until 16 cycles after the table took the last one. With
no output stall longer than about a hop, every hop ends before its slot is reclaimed, and none of
the above changes an update or its cycle.

In the diversity build links 16 to 31 have no slots and raise no hop end, and their table rows
stay at their reset values.

Register reads
~~~~~~~~~~~~~~

A read of SCORE_DATA makes a score read of the entry that SCORE_SELECT names in the cycle after
the read address is taken, and its RVALID comes four cycles later than that of other registers. A
read of PROPOSAL_LO or PROPOSAL_HI makes a snapshot read in that same cycle, and its RVALID comes
two cycles later than that of other registers. What a score read returns when it meets an update,
and how the two proposal words form one snapshot, is stated in Score reads and Proposal snapshot
above. A read of SCORE_DATA while SCORE_SELECT names a frequency above 39 or a link the build
does not have is answered with SLVERR and makes no score read.

Each hop end whose update changes the link's proposal sets IRQ_STATUS bit 7 (proposal_change) of
the link.

Active set, arming and start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each link has an active set of 40 bits, all ones after reset, and at most one armed change, which
is a set and an instant (a hop counter value). The timebase draws every hop's frequency from the
set in force for that hop. An armed set becomes active at the apply point at which the hop counter
takes the instant's value, so the hop with that number is the first on the new set. Nothing else
happens at that apply point, and the quality table does not see the switch.

An arm writes a new set and its instant. With H the link's hop counter as it stands after the
apply point of the arm's own cycle, it is refused when

* the set holds fewer than 20 frequencies (code 1), or
* d = (instant - H) mod 2^16 is not between 2 and 2^15 - 1 (code 2).

When both hold, code 1 is given. A refused arm raises the set_refused cause, records its code and
leaves an earlier armed change in place. An accepted arm replaces any earlier armed change and
clears the code. Arms are taken whether the link runs or not, and a stopped link keeps its hop
counter, so an arm written before the first start of a link is judged against hop counter 0.

A start loads the active set from the start-set register, which software sets to the set in force
at START_HOP. It keeps an armed change whose instant lies 1 to 2^15 - 1 hops past START_HOP and
cancels any other. A link restarted after a stop or a skew error, before or after an instant it
had agreed with the body pack, therefore comes back on the body pack's set. A start set of fewer
than 20 frequencies cannot be drawn from. Such a start loads all 40 frequencies instead, raises
set_refused and records code 3, and the arm rule above does not look at the start set. A stop and
a cold restart keep the active set and the armed change.

For example, link 4 runs at hop 1,000 and software arms a set of 30 frequencies for instant 1,300.
Hops 1,001 to 1,299 use the old set and hop 1,300 is the first on the new one. If the link takes
a skew error at hop 1,100, software writes START_HOP 1,180 and the old set into START_SET, and the
start keeps the armed change (d = 120), so the link still changes sets at hop 1,300 with the body
pack. Had the restart come at START_HOP 1,320, the start would cancel the arm, and software writes
the new set into START_SET.

Timing
~~~~~~

The arm cycle is the cycle after the arm's write cycle. When the link reaches its apply point in
the arm cycle (the cycle before hop_regs_apply is high), H is the new hop counter and an armed
change whose instant is that counter has just become active, so the new arm is judged against the
new hop and can replace nothing but a later change. The hop sequencer registers the arm and counts
its set, and the link takes it in the cycle after the arm cycle, against its registered hop
counter. An apply point in that later cycle therefore comes after the arm. An armed change whose
instant is that apply point's hop still becomes active there, and a new arm accepted in the same
cycle becomes the next armed change, whose instant can then be the next hop. In the register
map's terms, an arm whose write cycle is two cycles before the link's apply cycle, or later, sees
the new hop counter, and one written three or more cycles before sees the old one. ACTIVE_SET_LO
and ACTIVE_SET_HI show the outcome from the read cycle three cycles after the write cycle, and
IRQ_STATUS shows set_refused from four cycles after it. A start takes effect in the
cycle after its write cycle in the same way, and ACTIVE_SET shows the start set from two cycles
after it. A switch at an instant shows in ACTIVE_SET from the apply cycle, together with the new
hop in STATUS.

The frequency of a hop is known one hop early. Right after an apply point or a start, the link asks
the shared set select for the next hop's frequency on its active set, and a second time on the
armed set when an armed change has the next hop's number as its instant. An arm accepted during
the hop has an instant at least two hops past the current one, so it cannot change the set of the
next hop, and it can only take away a change for the next hop by replacing it. At the apply point
the link takes the answer on the set that is then in force. The select takes one request per
cycle. Each link shows one request at a time, the start's first, and the links are served in
rotating order, so a link waits at most 32 cycles per request. With the five cycles of the
select, its first answer comes within 38 cycles of the start or apply point and its third within
104, far inside a hop.

The first hop of a start has no hop before it. With all 40 frequencies in the start set its
frequency is the release's, taken in the start's cycle. With any other start set, also one below
the floor that loads all 40, the link asks the select first, and the first hop's record and retune request wait for the answer, which comes
within 38 cycles and long before the slot's position 0. The link's idle bit stays clear while
such an answer is outstanding.

Registers
~~~~~~~~~

Every register of the table below is built, and the register map describes each of them with
the register map's conventions. The shadow settings are applied at the link's apply point like
CFG. The sets, the start set, the instant and the arm follow the rules above and are not shadow
settings. The link arrays sit in the hop-set page from 0xA00, one word per link in each, and the
words of links beyond the build's link count are unmapped, as in the erasure page. 0xF80 to
0xFFF stays unmapped. In the register file a write to the quality registers is decoded by
blx_regs_hopset_quality and one to the set registers by blx_regs_hopset_set, and an address hits
at most one of them. Reads of both are decoded with the rest of the map when the read address is
taken.

============ ================== ====== ============ =====================================================
offset       name               access reset        content
============ ================== ====== ============ =====================================================
0x020        SCORE_SELECT       RW     0x00000000   link in 4:0, frequency in 13:8
0x024        SCORE_DATA         RO     \-           the selected entry, fields as in the table
0xA00 + 4 k  HOPSET_CFG[k]      RW     0x0E100050   shadow settings, fields below
0xA80 + 4 k  HOPSET_LEVEL[k]    RW     0x40008000   shadow bad_level in 15:0, good_level in 31:16
0xB00 + 4 k  HOPSET_RETURN[k]   RW     0x20005000   shadow margin in 15:0, return_score in 31:16
0xB80 + 4 k  NEXT_SET_LO[k]     RW     0xFFFFFFFF   set to arm, bits 31:0
0xC00 + 4 k  NEXT_SET_ARM[k]    RW     0x000000FF   set bits 39:32 in 7:0, instant in 31:16, a write arms
0xC80 + 4 k  START_SET_LO[k]    RW     0xFFFFFFFF   set loaded by a start, bits 31:0
0xD00 + 4 k  START_SET_HI[k]    RW     0x000000FF   set loaded by a start, bits 39:32 in 7:0
0xD80 + 4 k  ACTIVE_SET_LO[k]   RO     0xFFFFFFFF   active set, bits 31:0
0xE00 + 4 k  ACTIVE_SET_HI[k]   RO     0x000028FF   active set status, fields below
0xE80 + 4 k  PROPOSAL_LO[k]     RO     0xFFFFFFFF   proposal bits 31:0, captures the high word
0xF00 + 4 k  PROPOSAL_HI[k]     RO     0x000028FF   the high word of the snapshot above
============ ================== ====== ============ =====================================================

HOPSET_CFG:

====== =============== ======= ==============================================================
bits   field           reset   meaning
====== =============== ======= ==============================================================
0      quality_en      0       book hops and step the pointer
7:4    score_shift     5       k
15:8   floor_level     0       a missed search is quiet below floor_level x 2^12 of energy
30:16  hold_time       0x0E10  3,600 visits, 60 s at the nominal hop rate
====== =============== ======= ==============================================================

ACTIVE_SET_HI:

====== =============== ======= ==============================================================
bits   field           reset   meaning
====== =============== ======= ==============================================================
7:0    set_hi          0xFF    active set, bits 39:32
13:8   size            40      frequencies in the active set
16     armed           0       a change waits for its instant
18:17  refusal         0       code of the last refusal (1 and 2 arms, 3 a start), cleared
                               by an accepted arm
====== =============== ======= ==============================================================

A read of SCORE_DATA makes a score read of the selected entry, and its RVALID comes four cycles
later than that of other registers, with the outcome of the score reads above. A read of
PROPOSAL_LO captures the snapshot of the link, and a read of PROPOSAL_HI returns and releases it.
Two new causes take IRQ_STATUS bits 6 (set_refused, an arm was refused) and 7 (proposal_change,
quality_change_valid for the link). The reset values of k and the margin come from the runs
above. Those of the levels, the return score and the hold time are a starting point, and none of
them has been tuned against a measured interferer.

A change of set follows this sequence:

1. Software reads PROPOSAL_LO and PROPOSAL_HI of the link and checks the change count against the
   last one it used.
2. It sends the proposal and an instant, a few hundred hops ahead, to the body pack.
3. It writes NEXT_SET_LO and then NEXT_SET_ARM with the same set and instant, and reads
   ACTIVE_SET_HI to see the armed bit set and no refusal.
4. It keeps the agreed set and instant, so that a restart before the instant can load START_SET
   with the set in force at START_HOP.

Verification
------------

The unit tests compare both sub-units with the reference model cycle by cycle, and hop_set_ctrl
compares the timebase's sets, arms and retune requests with the reference model's timebase.

=================== ============================================================================
test                checks
=================== ============================================================================
hop_set_select      every output against the model for random sets of 20 to 40 frequencies, the
                    full set against the release's frequency for every draw, sets at the floor,
                    back-to-back requests, and the uniformity of the ranks
hop_quality         every write, proposal, size, change count, strobe and read against the model:
                    booked and unbooked hops (cold, quiet misses, no equalized symbol, disabled),
                    the reciprocal for 1 to 14 symbols, bursts at the ceiling, the proposal rule
                    with the margin and the floor of 20, a link bad on every frequency and a link
                    with its body pack off proposing nothing out, return after the hold time and a
                    second exit while the interferer stays, the pointer meeting the measured
                    frequency, 32 links ending hops back to back, score reads meeting updates of
                    the same entry, and snapshots read across a proposal change
hop_set_ctrl        the hop sequencer of both builds on four links, with every retune
                    request, active set, size, armed bit, refusal code and set_refused strobe
                    compared with the model in every cycle: arms of 19 and 20 frequencies,
                    instants passed, current, 1, 2, 2^15 - 1 and 2^15 ahead, a refused arm that
                    keeps an armed change, a second arm replacing the first, arms in the cycle
                    before, of and after an apply point, the hop counter wrapping between arm and
                    instant, an arm before the first start, cold restart and stop with an armed
                    change, starts 4 and 1 hops before the instant, at it and past it, start sets
                    of 19, 20, 24 and 31 frequencies, and random arms on every link
=================== ============================================================================

At the top level, top_load_quality and its diversity line read the whole table back and compare
it with the model. top_load_quality_set and top_load_quality_set_div do the same with every link
started on a random set of 24 frequencies, so the retunes, the LLRs and the table are compared
while no hop is drawn from all 40. Note that the set a slot takes only decides whether the hop's
frequency may be booked, and a hop's frequency always lies in its own set. A slot given all 40
frequencies therefore books exactly what a slot given the active set books, and no run so far can
tell the two apart. Only a slot that took another hop's set, at a switch to a set without the new
hop's frequency, would show.

The bound checkers assert, in every simulation, that no entry is read for an update while an
earlier update of it is unwritten, that the size is between 20 and 40 and equals the number of
bits in the proposal, that every pointer is below 40, that the score sum equals the sum over the
proposal as a shadow copy of the table holds it, that two hop ends of one link are at least 16
cycles apart, and that the set select's size matches its set. In the hop sequencer they assert
that every active and armed set holds at least 20 frequencies and its size is its count, that an
armed instant lies 1 to 2^15 - 1 hops ahead, that the next hop's frequency and the start's
frequency are in before the apply point, and that the shared set select serves present links
only.
The register file's checker asserts that hop_regs_start is high on exactly the apply strobe in
the cycle after a start command of the link.

The regfile unit test drives a start, an apply point and a stop followed one cycle later by the
apply point of its tail, as the hop sequencer makes them, with quality_en set and clear. The hop
slots must take only the first strobe as a start, and the hop that ended in the stop's tail must
still be open for its last decision errors and its end, with the gathering's checks of errors and
ends switched on.
