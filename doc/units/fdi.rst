=====================================
Frequency deinterleaver (dld_fdi)
=====================================

1. Design
=========

dld_fdi folds the frequency deinterleaver into the transform engine's read
addressing. For body symbol j = 0 to 3,779 it looks up the carrier k = perm[j]
in the loaded permutation table, converts k to the engine's physical location
and reads that word, so the equalizer receives the carriers in deinterleaved
order. The equalized symbols come back from dld_eq in the same order. The 36
SI symbols are dropped and the 3,744 data symbols are packed, with the frame
number and mode, into dld_eq_tdi_t toward the time deinterleaver. The
symbol and its CSI pass unchanged, at the level that the level rule of the
interface specification (section Signal levels) gives for them. A credit
counter limits the carriers in flight, so a stall of tdi of any length stops
the reads and loses nothing.

2. Ports
========

The ports are those of the instance in dld_top. The table below lists them.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - cfg_rx
     - in
     - dld_cfg_rx_t
     - not used. mode.carrier comes in the tag of fseq_fdi_frame, sampled
       with the EQ_STEP_OUTPUT pulse (section 4)
   * - tbl_req, fdi_ctrl_tbl_rdata
     - in, out
     - dld_tbl_req_t, 32 bits
     - table regions TBL_PERM0 to TBL_PERM3
   * - fseq_fdi_step_valid, fseq_fdi_step, fseq_fdi_frame
     - in
     - 1, dld_eq_step_e, dld_ring_frame_t
     - the equalizer's step pulses. Only EQ_STEP_OUTPUT is acted on, and
       frame_num is sampled with it
   * - fdi_xf_rd_en, fdi_xf_rd_addr
     - out
     - 1, 12 bits
     - engine reads
   * - eq_fdi_pos_rd_en, eq_fdi_pos_rd_carrier
     - in
     - 1, 12 bits
     - inverse permutation read by dld_eq in the slice pass (section 3)
   * - fdi_eq_pos
     - out
     - 12 bits
     - position j of the carrier read, one cycle after the read
   * - fdi_eq_valid, fdi_eq_carrier, fdi_eq_last
     - out
     - 1, 12 bits, 1
     - carrier index k, XF_RD_LAT (3) cycles after its read, last on j = 3,779
   * - eq_fdi_valid, fdi_eq_ready, eq_fdi_sym, eq_fdi_mode, eq_fdi_disc
     - in, out, in, in, in
     - 1, 1, dld_sym_t, dld_data_mode_t, 1
     - equalized symbol stream from dld_eq
   * - fdi_tdi_valid, tdi_fdi_ready, fdi_tdi_data
     - out, in, out
     - 1, 1, dld_eq_tdi_t
     - data symbols toward tdi

3. Permutation table
====================

Entry j (0 to 3,779) sits in region TBL_PERM0 + floor(j / 1,024) at word
j mod 1,024, bits [11:0], and gives the carrier perm[j] of body symbol j.
Writes beyond entry 3,779 (region TBL_PERM3, words 708 and up) are ignored
and their reads return 0. Read data appears on fdi_ctrl_tbl_rdata two cycles
after the request and is 0 otherwise. Entries must be below 3,780 and form a
permutation. The unit does not check this.

The table is packed sixteen entries to a 192-bit row, entry j in row j[11:4]
and slot j[3:0]. The rows lie in a one-read one-write RAM of 237 words whose
bit write mask lets one entry be written alone. A write cycle uses the write
port only, and a lookup or table read uses the read port, with its slot
registered to select the entry a cycle later. The table therefore keeps the
timing of a one-port RAM of 3,780 words. Its macros are given in the table
below.

======================  ============  ======================  ==========
Memory                  Words x bits  Macros                  Macro bits
======================  ============  ======================  ==========
Permutation rows        237 x 192     6 fakeregfile_128x64    49,152
======================  ============  ======================  ==========

A second RAM of 3,780 words of 12 bits holds the inverse permutation. Every
write of entry j with a carrier k below 3,780 also writes j at word k of that
RAM, so after a complete load it gives the position j of every carrier k. An
entry written with k of 3,780 or more leaves the inverse unchanged, and a
table that is not a permutation leaves stale words in it. The inverse is not
readable over APB. dld_eq reads it during the slice pass (equalizer
specification, section 9.3) with eq_fdi_pos_rd_en and eq_fdi_pos_rd_carrier,
and fdi_eq_pos holds the word in the next cycle. A table write in the same
cycle takes the RAM, but tables are written only while the receiver is
stopped.

4. Read addressing
==================

Carrier k lies at physical location

   a = 60 (k mod 63) + floor(k / 63).

The quotient is found without a divider as q = (k x 4,162) >> 18, which
equals floor(k / 63) for every k below 3,780, then a = 60 (k - 63 q) + q. The
read for symbol j is issued four cycles after its permutation lookup. Reads
follow j in increasing order, one per cycle while credits remain.

A single-carrier body has no frequency interleaver (interface
specification, section Single-carrier frames), and the inverse job leaves it
in time order. When the frame's tag has mode.carrier at 1 at the step pulse, the unit
therefore reads symbol j at location a = j and presents k = j on
fdi_eq_carrier, with the same timing, credits and packing. The permutation
table is not used for that frame. The parameter SMALL removes the bypass,
and the small build reads every frame through the permutation.

5. Credits
==========

A credit is taken when the permutation lookup of a symbol is issued and
returned when that symbol is transferred from dld_eq on eq_fdi. At most 32
symbols hold a credit, which is the depth of the equalizer's output buffer.
When tdi stops taking symbols the two-entry output buffer of dld_fdi fills,
eq_fdi stops, and no new read is issued once 32 credits are out. Reads
resume when symbols leave. With tdi always ready the frame is read in about
3,790 cycles plus the SI decision time of the equalizer.

6. Packing
==========

Transfers from dld_eq are counted from 0 at each EQ_STEP_OUTPUT pulse.
Transfers 0 to 35 are SI symbols and are accepted and dropped. Transfers 36 to
3,779 are pushed into a two-entry buffer toward tdi with the fields below.

.. list-table::
   :header-rows: 1

   * - dld_eq_tdi_t field
     - Value
   * - sym
     - eq_fdi_sym
   * - frame_start
     - 1 on transfer 36, 0 otherwise
   * - frame_num
     - frame_num sampled with the step pulse
   * - mode
     - eq_fdi_mode
   * - disc
     - eq_fdi_disc

7. Reset
========

All control state is reset. fdi_eq_ready is low while rst_n is low and in the
first cycle after it. The permutation RAM is not cleared. A step pulse while a
frame is still being read is ignored.

8. Verification
===============

The unit is tested with dld_eq by make test-eq. frames_auto_mode checks
every engine read address against the permutation composed with the output
map and every data symbol, in order, with tdi ready on a random 50% and 30% of
cycles. long_tdi_stall holds tdi off for 20,000 cycles in mid-frame and checks that
no read is issued during the stall and that the frame arrives whole.
table_readback reads back the permutation entries. sc_frames_auto_mode
(make test-eq_sc) checks that a single-carrier frame is read at locations 0
to 3,779 in order, and mc_frame_after_sc that the next multi-carrier frame
reads through the permutation again. The inverse permutation
is checked through the SI carriers of the slice pass (slice_pass_modes). The bound checker
asserts the credit limit, read addresses below 3,780, the hold rule toward
tdi and the table return rule.
