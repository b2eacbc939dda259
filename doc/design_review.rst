Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. Each finding below came with a
concrete failing case. The first eleven rows are from that review, and the
five after them from a second review of the revised plan. The last row comes
from the design, where it showed up while the walk timing of the interface
specification was worked out, and the protocol model finds it too. The
"Covered by" column names the entries of ``dv/tests.list`` or the make
targets that show the case.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 3-bit burst across a single bit makes a shadow row uncorrectable.
       Every write to it then returns SLVERR and every commit walk fails, so
       the tables can't be retuned until reset.
     - high
     - TABLE_CLEAR writes the all-zero codeword to one shadow row (ROW) or to
       the whole shadow bank (BANK), after which the row is rewritten.
     - ``top_ue_repair`` (two-symbol error in a shadow row, commit fails with
       UE, write returns SLVERR, row clear, rewrite, commit, frames compared)
   * - ROLLBACK is accepted and a shadow write follows before the BC0, so the
       bank goes active with changed content under an old epoch.
     - high
     - From an accepted ROLLBACK until the swap the shadow is locked and
       COMMIT returns SLVERR.
     - ``top_rollback`` (write and COMMIT after ROLLBACK both return SLVERR,
       frames after the BC0 carry the previous epoch and configuration)
   * - After a swap, crossings tagged with the old bank still read its JET
       SRAMs, while APB reads and a new commit walk use the same phases.
     - high
     - A bank in use takes no shadow-side access in phases 0 to 7. Writes and
       clears return SLVERR, reads go to phase 8, the walk waits for the
       drain to end.
     - ``top_drain`` (jets in every slot, commit, read the old bank's JET rows
       at once and commit again, every frame compared)
   * - Reset in mid-traffic leaves old rows in the SRAMs, and relocked lanes
       read them under epoch 0.
     - high
     - The lanes lock and the timing starts only after both banks are cleared.
       CONFIGURED stays clear until the first commit.
     - ``top_reset_traffic_core8`` and ``top_reset_traffic_lite`` (reset
       under traffic, every later frame has CONFIGURED clear and no energy,
       an APB access in the first cycle after reset)
   * - A scrub read of a shadow row is still decoding when an APB
       read-modify-write of the row writes it. The correction then restores
       the old row and the write is lost.
     - high
     - A correction is dropped if its SRAM was written after its read was
       issued.
     - Murphi model of the table access protocol (``make model``), and
       ``mem_core16`` and ``mem_core8`` (writes straddling phase 8 on rows
       with correctable upsets, read back)
   * - Only output lane 0 carried the epoch, so lane 1 frames had none.
     - medium
     - Both lanes start with the same header word.
     - ``top_commit_random`` to ``top_commit_random_s5`` (200 commits in five
       runs of 40, epoch and content of both lanes)
   * - A captured ring replayed at another BCN fails the BCN and BC0 checks on
       every lane.
     - medium
     - Playback starts at the crossing whose BCN equals the stored BCN of the
       first played entry.
     - ``top_spy_review_case`` (a ring captured at BCN 24 to 87 and played
       150 crossings later waits for the stored BCN, and every played frame
       passes the link checks and matches the captured one) and
       ``top_spy_replay`` (played frames equal the captured ones at the same
       BCN)
   * - Even CORE 8 is far past 40,000 cells, so a whole-block layout does not
       fit the flow.
     - high
     - Layout runs unit by unit at CORE 8 from one config and SDC, with
       dct_mem as its slices. make synth times the full design.
     - ``make synth`` and ``make pnr`` (figures in Physical design,
       Synthesis and Layout, which also lists the layout units that have not
       passed)
   * - Software reading back the active JET table takes every phase 8, so no
       write-back or scrub runs and upsets pile up.
     - medium
     - A pending write-back goes first, then scrub reads and APB reads of a
       bank in use take turns.
     - ``mem_core16`` and ``mem_core8`` (continuous reads of a bank in use
       with upsets, every row scrubbed within the bound)
   * - With the read point at the latest lane of the lock window, lanes that
       locked at small skews leave no room for a lane that later slips to
       skew 4.
     - medium
     - The read point is the window's first word plus 4.
     - ``lnk_core16`` and ``top_lane_slip`` (lock with skews 0 to 2, slip one
       lane to 4, data correct, latency still 72)
   * - A CAL row holds 27 bits per tower and layer, too few for 10-bit
       pedestal, gain and threshold.
     - medium
     - Pedestal 8 bits, gain 9 bits, threshold 10 bits.
     - ``top_cal_extremes`` (largest pedestal, gain and threshold against
       zero, mid-range and saturated inputs)
   * - The phase counter started only at the first lock, so an APB read of the
       active bank before lock waited for a phase 8 that never came and
       blocked the APB port, and scrubbing stood still.
     - high
     - The phase counter runs from the end of the bank clear. BCN and orbit
       wait for lock. At lock the phase is brought into step by holding phase
       8, and a memory operation starts only in the first cycle of a phase 8.
     - ``top_read_before_lock`` (active-bank reads and lane status with the
       links down)
   * - The first lane to send BC0 fixed the read point, so lanes that trained
       later at a legal skew on the other side were shut out for good.
     - high
     - The first lock needs every unmasked lane inside the chosen window, or
       FORCE_LOCK. Dead lanes are masked or forced past.
     - ``lnk_core16`` (one lane sends BC0 an orbit early, no lock until all
       are in, FORCE_LOCK), ``top_late_lane``
   * - A permanently stuck cell in an active CAL row refilled the write-back
       register every crossing. Write-back then took every phase 8, APB reads
       of that position hung and scrubbing stopped.
     - high
     - Write-back never takes two phase 8 slots in a row while a read waits,
       and a correction of another row replaces a pending correction of the
       row written back last.
     - ``mem_core16`` and ``mem_core8`` (stuck cell re-applied every
       crossing, APB reads complete within the bound, scrubbing continues)
   * - The number of tower rows in a full turn of phi was not stated, so the
       sine table could assume the wrong pitch and a model with the same
       assumption would agree.
     - medium
     - The ring has 80 rows of 4.5 degrees. PHI_OFFSET (0 to 79) is the ring
       row of core row 0, and row g is centred on (g + 0.5) x 4.5 degrees.
     - ``numpy_sums`` and ``cordic_numpy`` (NumPy, double precision from the
       stated pitch)
   * - The 24-bit orbit counter wraps every 25 minutes, and a plain
       comparison accepts a missed target orbit and swaps 25 minutes later.
     - medium
     - A target is in the future when ``(T - O) mod 2^24`` is between 1 and
       ``2^23 - 1``. ORBIT_PRESET lets a test start near the wrap.
     - ``top_orbit_wrap`` (orbit preset near the wrap, a missed target fails
       with PAST, a target across the wrap swaps)
   * - A commit is cancelled, or cut by a resync, while its checksum walk
       still has rows to read, and a ROLLBACK follows at once. The rollback
       swaps at the next BC0 and makes the walked bank active, so the walk
       can never read its last rows and keeps the table port. Every later
       table transfer then hangs.
     - high
     - ROLLBACK returns SLVERR while a checksum walk holds the table port,
       which the walk of an ended commit keeps up to its last row.
     - ``top_rollback_walk`` (CANCEL), ``top_rollback_walk_resync``
       (resync), and the protocol model (``make model``), which finds the
       hang with the old rule

Tau finder
----------

The tau finder changed the architecture, so its plan was reviewed in the same
way, against the requirements, the plan and the interface and sorter sections
of the block as built. The plan was fixed as each row states.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With a seed test over the 3 x 3 window only, T = 60 at core (5, 8)
       and T = 40 at (5, 6) both seed, and each takes the other as its phi
       strip. One deposit then gives two isolated taus of ET 100, and the
       ghost comes first because its slot is lower.
     - high
     - The seed test covers the whole 3 x 5 cluster footprint (eta +- 1,
       phi +- 2) with the e/gamma tie pattern.
     - ``top_tau_split_core8`` and ``top_tau_split_full`` (two peaks two phi
       rows apart, with and without a middle tower, give one tau, and
       equal-energy pairs at every offset of the footprint)
   * - Started one cycle after dct_egm at CORE 16, tau steps 6 and 7 read rows
       13 to 17 of a 12-row store after groups 1 and 2 of the next crossing
       have overwritten them. C and I of core rows 12 to 15 then mix two
       crossings.
     - medium
     - dct_tau runs its steps in the same cycles as dct_egm, and its row
       store is sized for the 7 x 7 window at that timing.
     - ``top_tau_back_to_back_full`` and ``top_tau_back_to_back_core8``
       (towers only in core rows 12 to 15 of one crossing and rows 1 to 5 of
       the next, every frame compared with the model), ``tau_core16``, and the
       dct_tau checker, which asserts the step schedule and compares the window
       of every step with the rows received for its crossing
   * - With ``EGM_EN=0`` the row-store modules shared with dct_egm are
       missing from the lite file list. A tau list held in the e/gamma delay
       of dct_srt is never loaded, because ``egm_srt_valid`` is tied low, so
       word 7 goes out stale.
     - medium
     - The lite build keeps the tau finder, and the shared modules are in the
       common file list. The tau list has its own done strobe and hold
       registers outside the e/gamma generate block. A ``TAU_EN=0`` build is
       linted, elaborated and run.
     - ``top_tau_lite`` (lite build with taus in every crossing), ``make
       lint`` and ``make elab`` of the notau build, and ``top_tau_notau``
   * - The three tau words make the checksum walk feed 12 parameter words
       instead of 9. RESULT in the CORE 16 commit example then moves from
       ``P0 + 4`` to ``P0 + 7``, and software that checksums 9 words gets
       MISMATCH. If the words were left out with ``TAU_EN=0``, software could
       not tell how many words to checksum.
     - low
     - The tau words are mapped and walked in every build, and the interface
       specification gives the 12-word walk timing. CAPS bit 2 (TAU) tells
       software whether the build has the tau finder.
     - ``top_commit_tau_full``, ``top_commit_tau_lite`` and
       ``top_commit_tau_notau`` (tau parameters changed, checksum over 12
       words, a 9-word checksum refused with MISMATCH),
       ``top_rollback_tau_full`` and ``top_rollback_tau_core8``, and the walk
       timing of ``top_contend_check_decision``,
       ``top_contend_walk_recommit`` and ``top_spy_capture_commit``

Halo exchange
-------------

The halo exchange changed the architecture as well, so its plan was reviewed
in the same way, against the requirements, the plan and the link ingest
sections of the interface specification as built. The plan was fixed as each
row states.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The plan allowed 0 or 1 board cycle per exchange hop, but an exchange
       link runs through a serializer, a channel and a deserializer like any
       lane and takes about 10 cycles or more. A halo header then arrives at
       offset 4 + 2 + 10 = 16, past the nine-cycle collection, so the chip
       never locks with the halo unmasked, and under FORCE_LOCK the halo
       lanes stay unaligned.
     - high
     - The board's hop latency h goes into HX_CTRL.HOP (0 to 31), and every
       link takes h or h + 1 cycles. In exchange mode every core lane passes
       a delay of HX_DELAY + HOP cycles ahead of the deskew, so all lanes land
       in a window of 6 offsets.
     - ``top_hx_hop_small_core8`` and ``top_hx_hop_small_full`` (HOP 0 and 1),
       ``top_hx_hop_large_core8`` and ``top_hx_hop_large_full`` (HOP 24 and
       31), each with h + 1 on some halo lanes and the output at
       ``E + HOP + 79``, ``top_hx_write_locked_core8`` and
       ``top_hx_write_locked_full`` (a lock with HOP 9 on a hop of 3 fails,
       the right HOP locks), ``board_hop_small`` and ``board_hop_large`` (six
       chips at HOP 0 to 2 and 20 to 30 with links of h and h + 1, every frame
       equal to the model on the map and to the run with duplicated links),
       ``hx_core16`` and ``hx_core8`` (the delay at every hop)
   * - Chip A locks while neighbour B is held in reset, with B's lanes masked
       or under FORCE_LOCK. A's lanes arrive at detector offset 3 and B's
       source lanes at 0, so after B's release its halo headers reach A two
       cycles before A's anchor, outside the relock range. The lanes stay
       zero and flagged until a resync, which cuts A's crossings. Any lane
       absent at the lock that is earlier than the anchor has the same
       problem in duplicated mode.
     - high
     - Taps 0 to 2S on every lane (S = 4 duplicated, 5 exchange) and a relock
       range of the 2S + 1 cycles up to the read point. The read point and
       the latency do not move. A masked lane relocks after it is unmasked.
     - ``top_hx_join_core8`` and ``top_hx_join_full`` (a lane absent at the
       lock, masked or forced past, sends S cycles before the anchor and is
       aligned at tap 2S from the next BCN 0 crossing in both modes, with
       frames equal to the model and the latency unchanged),
       ``top_hx_unmask_core8`` and ``top_hx_unmask_full``,
       ``board_h2_masked`` and ``board_h2_forced`` (the review's case on six
       chips, the late neighbour's halo aligned and clean from the next BCN 0
       crossing after its release and unmask), ``lnk_core16`` and
       ``lnk_core8`` (joins at tap 2S in both modes), and ``make formal``
       (the join proofs of the alignment: while locked, every unmasked lane
       whose header arrives 0 to 2S cycles before the read point of a BCN 0
       crossing takes that tap, and a cover reaches the join at tap 2S in
       both modes)
   * - Moving the read point to the window's first word plus 7 in both modes
       sends the output of a chip on duplicated links at E + 79, 75 cycles
       after the last word any of its lanes can deliver, and every E + 76
       test fails.
     - medium
     - The mode is taken from RX_EN at each lock. Duplicated links keep the
       5-offset window and the read point at the window's first word plus 4
       (E + 76). Exchange mode uses the core-lane delay, a 6-offset window
       and the read point at the first word plus 5.
     - ``top_hx_duplicated_latency_core8`` and
       ``top_hx_duplicated_latency_full`` (E + 76 at skews 0 and 4, also
       with HOP set and RX_EN zero), ``top_hx_latency_core8`` and
       ``top_hx_latency_full`` (exchange mode at skew 0 and at the full
       window, ``E + HOP + 79``), ``board_dup_skew0`` and
       ``board_dup_skew_full`` (six chips on duplicated links), the lock
       proofs of ``make formal`` with RX_EN free (window, read point and taps
       of either mode), and the latency check of every top-level test, which
       counts from the S of the lock
