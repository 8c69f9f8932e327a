Link statistics
===============

Every link keeps a small set of statistics for software: six event counters, the last pilot SNR,
a filtered EVM estimate and six interrupt causes. They sit in blx_link_stats inside the register
file, and the register map shows where software reads them. Statistics of one link are only
changed by events of that link.

Counters
--------

Each counter is 16 bits wide, starts at zero after reset and stops at 0xFFFF. It counts at the
clock edge that ends the cycle in which its event is reported.

=================== ========================================================================
counter             counts
=================== ========================================================================
search hits         pool_result_valid with pool_result.hit set, for pool_result.link
search misses       pool_result_valid with pool_result.hit clear, for pool_result.link
dropped symbols     cycles with sched_stats_dropped[k] high, plus
                    demap_stats_lost_valid with demap_stats_lost_link = k
late retunes        cycles with hop_stats_events[k].retune_late high
erased bins         eq_stats_erase_bins of each eq_stats_erase_valid pulse for
                    eq_stats_erase_link
burst symbols       eq_stats_erase_valid with eq_stats_erase_burst set, for
                    eq_stats_erase_link
=================== ========================================================================

A symbol is dropped in one of two ways, and both count here. The scheduler drops a symbol whose
window may already be overwritten before admission and pulses sched_stats_dropped[k] in that
cycle. A symbol that the FFT feed lost while reading its window is written by the demapper as a
dropped packet and pulses demap_stats_lost_valid with the link in demap_stats_lost_link in the
cycle of that write (output section). A scheduler drop of one link and a lost symbol of another
can come in the same cycle, and each is counted. A link's counter steps by at most one per cycle,
because its next head waits for the lost symbol's completion (scheduler section). A step past
0xFFFF leaves it at 0xFFFF.

The equalizer reports each job once, after its last equalized bin has left. The erased bin
counter adds that job's count of bins erased by the bin test (0 to 20) and stops at 0xFFFF, so a
sum past it reads 0xFFFF. A burst symbol reports no bins there, and counts one burst symbol
instead. With erasure off every report carries zero bins and no burst, and neither counter moves.

A taken start command clears the link's counters, SNR and EVM estimate at the write cycle, and
an event of that link in the same cycle is not counted. The link is idle then, so in normal
operation no event is lost this way.

Pilot SNR
---------

The SNR field holds the last est_stats_snr reported for the link, unchanged, in the format that
the channel estimation section defines. It reads zero until the first estimate arrives.

EVM estimate
------------

The EVM estimate smooths the demapper's per-symbol decision error (demap_stats_err, in the
format of the demapper section) with a one-pole filter whose pole is 1/16. The state s carries
four fraction bits, so it is 20 bits wide and starts at zero. Each error e of the link updates it
as

   s := s + ((16 e - s) >>> 4)

where >>> is an arithmetic shift of the signed 21-bit difference. The EVM field is s >> 4, which
has the format of demap_stats_err. The state never leaves the range 0 to 16 x 0xFFFF.

For example, a link that reports e = 1000 on every symbol after a start reads 62 after the first
symbol (s = 1000), 121 after the second (s = 1937), 643 after 16 symbols and 997 after 100. It
settles at 999 (s = 15985), because the shift rounds down and leaves the state up to 15/16 of a
step short when it approaches from below. From above it settles at e exactly.

An error reported in cycle n is visible in the EVM field from cycle n + 3. The filter has no
bypass between updates, so two errors of one link must be at least three cycles apart. The
datapath gives at least 32 cycles because a link has one job in the FFT path at a time, and a
checker asserts the spacing. A start clears the state and drops errors of the link still in the
filter.

Interrupt causes
----------------

A cause sets its status bit at the edge that ends the cycle in which it is reported, and a W1C
write of the same bit in that cycle leaves it set.

=================== ===================================================== ================
cause               reported by                                            status bit
=================== ===================================================== ================
search_miss         hop_stats_events[k].search_miss                       0
went_cold           hop_stats_events[k].went_cold                         1
dropped             sched_stats_dropped[k] or a lost symbol of link k     2
retune_late         hop_stats_events[k].retune_late                       3
skew_error          hop_stats_events[k].skew_error                        4
burst               eq_stats_erase_valid and eq_stats_erase_burst, for    5
                    eq_stats_erase_link
=================== ===================================================== ================

The search hit and miss counters follow the pool's results, while the search_miss cause follows
the hop sequencer, which reports only results that belong to the link's current hop and epoch.
In normal operation the two agree. The irq output and its timing are given in the register map.
