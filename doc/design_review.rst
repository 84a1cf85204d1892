==========================================
Inowroclaw-RXD Design Review Record
==========================================

1 Findings
==========

The architecture was reviewed twice before and during the design, and the
factorization engine's specification once more before its release, each
time apart from the design work and by working concrete cases through the
plan.
Each finding below was shown with a failing case. The last column names the
test or run that covers the fix.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A corrected word of the accumulating ring pair waits for a free cycle
       and is written back after later slots have updated it.
     - high
     - An owner write to the held address cancels the write-back.
       Write-back is off for the row accumulator, the accumulating pair and
       the event FIFO.
     - test_single_bit_upsets (top), test_edac_ram write-back and cancel cases, test_single_flip_in_pair (statistics unit)
   * - 2
     - The last ring writes of a slot meet the first reads of the next slot
       on one single-port entry.
     - high
     - SLOT_CYCLES includes the scatter read-modify-write latency.
     - test_window_statistics (builds small_up, odd, lanes3), test_blocks_and_window (statistics unit, with the one-access-per-RAM assertion), sequencer schedule test
   * - 3
     - Back-to-back beats and short bands make the next band read a row
       accumulator word before the previous band has written it.
     - high
     - Each bank is split in two RAMs, and sums still in the pipeline are
       forwarded.
     - test_random_binning (ingest unit, back-to-back beats, PIXELS 16 and 20), test_host_end_to_end
   * - 4
     - A factorization run overwrote the inactive bank while it still held
       coefficients waiting for their swap.
     - high
     - A run starts at cycle 0 of the first line of a block, after the swap.
     - test_pending_bank_not_written, test_onboard_window_fill (top), test_discard_sample_cycle (factorization unit)
   * - 5
     - HEAD moved only on write responses, so bursts in flight overwrote
       unread records.
     - high
     - An issue pointer advances on issue and bursts never exceed the free
       space.
     - test_full_output_ring, test_axi_random_backpressure (top), test_full_ring (writer unit)
   * - 6
     - A band-map commit emptied the ring while the previous line was still
       in its schedule.
     - high
     - The statistics side changes at cycle 0 of the first line under the new
       configuration, and entries carry an epoch.
     - test_bandmap_change_midstream, test_stats_restart_midstream, test_commit_at_first_beat (top), test_restart_discards_block (statistics unit)
   * - 7
     - At LANES = 7 a slot's pixels span three words of a band, but the slot
       allowed two.
     - medium
     - Words per band are the largest over slots, and SLOT_CYCLES uses it.
     - transposer unit tests at LANES 7, sequencer schedule test at LANES 7, test_host_end_to_end and test_window_statistics on build lanes7
   * - 8
     - One shared table made a mask change restart the statistics, and a
       second commit could restore an old band map.
     - medium
     - Separate tables and commits, and a background copy after each swap.
     - test_mask_change_keeps_statistics, test_table_busy_refusals (top), test_busy_mask and test_bandmap_refused (ingest unit)
   * - 9
     - In host-loaded mode the banks swapped back and forth every block.
     - medium
     - A pending flag per bank, cleared by the swap. Uploads are accepted as
       soon as the mode is selected.
     - test_upload_while_pending, test_default_two_lines (top), test_host_upload_and_swap (coefficient unit)
   * - 10
     - A 64-bit accumulator cannot hold n S - s s\ :sup:`T` at the largest
       build.
     - medium
     - 72-bit accumulator.
     - factorization unit tests at the largest counts (n = 2\ :sup:`18`, full-scale samples), test_factor_model.py
   * - 11
     - A 256-bit FIFO word needs 10 check bits, and one error drops two
       records.
     - low
     - Two 137-bit codewords per FIFO word.
     - test_double_bit_fifo (top), test_uncorrectable_word (writer unit)
   * - 12
     - A sudden change of background makes every pixel excluded, the window
       empties, and every later run fails on a zero pivot, so the detector
       stays locked on the old statistics.
     - high
     - A window whose pixel count is below MIN_COUNT starts a statistics
       restart instead of a run.
     - test_background_change (top), low-count cases of the factorization unit tests
   * - 13
     - A host upload started while a bank is pending lets a mix of two
       uploads be swapped in.
     - high
     - The first write of an upload clears the inactive bank's pending and
       valid flags.
     - test_upload_while_pending (top), test_second_upload_clears_pending (coefficient unit)
   * - 14
     - An uncorrectable FIFO record inside an issued burst leaves the burst
       one beat short until new records arrive.
     - medium
     - A void record takes its place and the loss is counted.
     - test_double_bit_fifo (top), test_uncorrectable_word (writer unit)
   * - 15
     - Host writes during the background copy are overwritten, and a write
       between commit and swap changes a checked band map.
     - medium
     - A table is busy from its commit until the copy ends, and writes and
       commits are refused while busy.
     - test_table_busy_refusals, test_commit_at_first_beat (top), test_busy_mask (ingest unit)
   * - 16
     - With PIXELS/4 not a power of two the top address bit does not split a
       band in half, and a tail write meets a head read.
     - high
     - The split is at half the words in use, with a RAM per word where half
       a band is shorter than the write pipeline.
     - test_random_binning (ingest unit, PIXELS 20, 36 and 1028), test_window_statistics on build odd (PIXELS 20)
   * - 17
     - An entry of W can exceed the largest diagonal entry by the square root
       of the condition number, so a loaded condition number of 78,000 gave
       a range failure at every run.
     - high
     - Nine bits of headroom in the W format of the engine.
     - test_review_hadamard, test_range_failure (factorization unit), test_factor_model.py
   * - 18
     - An Lq entry out of the 32-bit range wrapped, and a run that should
       fail on its pivot ended with a wrong W.
     - medium
     - An Lq outside the range stops the run with a range failure.
     - test_review_lq_range (factorization unit), test_factor_model.py
   * - 19
     - A host upload started during step 5 mixed host and run words in one
       bank, which was then swapped in.
     - high
     - Host mode or an open upload in any cycle of step 5 ends the run
       without a result.
     - test_step5_interrupt, test_discard_sample_cycle (factorization unit), test_host_mode_toggle (top)
   * - 20
     - Clearing host mode during an upload left it open, so every later run
       was discarded.
     - medium
     - Clearing host mode closes the upload, and UPLOAD_DONE needs host
       mode and an open upload.
     - test_upload_refused_outside_host_mode (coefficient unit)
   * - 21
     - An uncorrectable word in the pending inactive bank had no stated
       action.
     - medium
     - The bank becomes invalid and not pending, so it is not swapped in.
     - test_double_in_pending_bank (coefficient unit)
   * - 22
     - The step start cycles, the stale bit's life, a restart with a pending
       bank and wrapping block numbers allowed two readings.
     - low
     - The Inowroclaw-RXD Specification states each, in sections 10.1,
       10.10, 5.5 and 9.
     - run-end cycle checks of every factorization unit test, test_pivot_failure_midstream, test_stats_restart_midstream (top)

2 Segmented Statistics
======================

The plan of the segmented statistics (Inowroclaw-RXD Specification,
section 11) was reviewed before its design. The findings below were each
shown with a failing case, and the last column names the test or run that
covers the fix.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A SEGMENTS 4 build in the global mode writes only region 0 of each
       ring entry, while the walker swept every word of a complete entry.
       About 970 never-written words per entry read as uncorrectable, were
       reported on every sweep and killed every entry, so the detector never
       got statistics.
     - high
     - The walker sweeps only the regions of the active segments, and the
       sweep period is stated per mode.
     - test_walker_global_mode (top, build seg_bl4), test_walker_range
       (statistics unit), walker sweep tests of the range builds
   * - S2
     - Host banks were kept across a change of CTRL.SEGMENTED. Leaving the
       segmented mode, segment 0's host W, fitted to pixels 0 to 255, scored
       all 1,024 pixels for 72 lines without a stale mark, and entering it
       brought back old host halves of other segments.
     - high
     - A change of CTRL.SEGMENTED invalidates every bank half, except a host
       half uploaded while CTRL.SEGMENTED already held the new mode.
     - test_mode_changes (top, build seg_bl4), test_mode_change_invalidates
       (coefficient unit)
   * - S3
     - Changing the upload segment in the middle of an upload wrote into
       another segment's pending half, which UPLOAD_DONE then marked pending
       again, so a half-written mix was swapped in.
     - medium
     - The segment is latched at the first write of an upload, UPLOAD_DONE
       acts on it, and a segment change while an upload is open is refused
       with SLVERR.
     - test_upload_by_segment (top, build seg_bl4), test_upload_seg and
       test_upload_open_edge (register unit), test_seg_uploads (coefficient
       unit)
   * - S4
     - "SEGMENTS divides SLOTS" and "SEGMENTS <= BLOCK_LINES" left the odd
       build (7 slots) and every BLOCK_LINES 2 build without useful
       segmentation, and made a slot count such as 293 unsegmentable.
     - medium
     - Segments of ceil or floor of SLOTS / SEGMENTS slots, with the scatter
       chain's parity taken from the slots a segment has left in the block,
       and several run slots a line where FACTOR_CYCLES fits LINE_MIN more
       than once, with the build check SEGMENTS <= BLOCK_LINES x
       RUNS_PER_LINE.
     - test_segmented_window_fill (top, build odd with 7 slots in 3
       segments), test_materials_by_segment (top, build seg_runs with
       RUNS_PER_LINE 3, BLOCK_LINES 2 and 5 segments), test_segmented_chains
       (statistics unit), segment tests of the sequencer unit, the
       sequencer's run-slot proof
   * - S5
     - The ring's diagnostic window addressed 1,024 words and one count per
       entry, so regions 2 and 3 of a default entry and the per-segment
       counts could not be read, and a select above 1,023 wrapped silently.
     - medium
     - The diagnostic window reaches every word of every region and every
       per-segment count, and refuses a select past the entry with SLVERR.
     - test_diagnostic_window_regions (top, build seg_bl4), test_diag_window
       (statistics unit), test_diag_window_extent (register unit)
