The tables hold every constant of the standard that the block does not build
in. Regions 1 to 11 of the APB space are windows onto them: paddr[15:12]
selects the table region and paddr[11:2] the 32-bit word within it.
TBL_RRC and TBL_OUTER reset to zero with rst_n (front end specification,
section 4.6). The other tables are RAM and keep their contents. Every table
that a mode uses must be loaded before the receiver is enabled, and TBL_RRC
and TBL_OUTER again after every core reset.

Access
------

Tables can be accessed only while the receiver is stopped, that is while
CTRL.RX_ENABLE is clear and STATUS.IDLE is set (STATUS.TBL_OPEN). Control
forwards each accepted access to the owning unit as a one-cycle request. A
table write must have all four strobes set. A table read completes with four
wait states, and a table write with one.

An access is refused with PSLVERR, without a request to any unit, in the
cases below.

* The receiver runs (STATUS.TBL_OPEN is clear).
* The word lies past the end of its region (see the region table).
* A write has a strobe clear.
* The region is absent in the build (TBL_NR in the small build).

Words inside a region that a table format leaves unused (for example word
4p+3 of TBL_SI) are accepted, written words are ignored and reads return zero,
unless the owning unit's specification says otherwise.
Bits that a format leaves unused are not stored and read as zero, except in
TBL_HDR, whose 192 words are stored whole (acquisition specification,
section 3).

Regions
-------

The regions are listed below with their owners and sizes.

======  ===========  ==============  =====  ==========================================
Region  Name         Owner           Words  Content
======  ===========  ==============  =====  ==========================================
1       TBL_HDR      acq (chest)     192    Frame header patterns.
2       TBL_RRC      frontend        65     Matched filter coefficients.
3       TBL_SI       eq              320    SI patterns and SI mode map.
4       TBL_PERM0    fdi             1024   Permutation entries 0 to 1023.
5       TBL_PERM1    fdi             1024   Permutation entries 1024 to 2047.
6       TBL_PERM2    fdi             1024   Permutation entries 2048 to 3071.
7       TBL_PERM3    fdi             708    Permutation entries 3072 to 3779.
8       TBL_NR       demap           256    NR codebook (large build only).
9       TBL_LDPC0    ldpc            1024   LDPC shift list, linear words 0 to 1023.
10      TBL_LDPC1    ldpc            512    LDPC shift list, linear words 1024 to 1535.
11      TBL_OUTER    outer           4      BCH and descrambler polynomials.
12-15   \-           \-              0      Unmapped.
======  ===========  ==============  =====  ==========================================

Writes to TBL_HDR are also captured by the channel estimator into its own
copy. Read data come from acquisition.

Formats
-------

TBL_HDR
~~~~~~~

Word mode x 64 + w (w = 0 to 63) holds header symbols 32w to 32w + 31 of
header mode mode (0 PN420, 1 PN595, 2 PN945). Bit b of the word is symbol
32w + b. A zero bit is the symbol +1+j and a one bit the symbol -1-j. A header
holds 420, 595 or 945 symbols, the whole header including its pre- and
post-extension, so words 14 to 63, 19 to 63 and 30 to 63 of the three modes
are unused.

TBL_RRC
~~~~~~~

Word n (n = 0 to 64) holds the coefficient c[n] in bits [15:0], signed
two's complement in 1.15 format. c[0] is the centre tap and the filter is
symmetric, so tap c[-n] equals c[n]. Bits [31:16] are unused.

TBL_SI
~~~~~~

Pattern p (p = 0 to 63) occupies words 4p to 4p + 2, 72 bits. The three words
form a 96-bit little-endian value (word 4p in bits [31:0]). Symbol s
(s = 0 to 35) of the pattern is bits [2s+1:2s]: bit 2s is the sign of I and
bit 2s+1 the sign of Q, and a zero bit means positive.

Word 256 + p is the SI mode map entry of pattern p, with the fields below.

=======  ======  ===================================================
Bits     Field   Description
=======  ======  ===================================================
2:0      QAM     Constellation, coded as MODE.QAM.
5:4      RATE    Code rate, coded as MODE.RATE.
25:16    TDI_M   Interleaver depth M, 1 to 720. Any value in that
                 range may be loaded, and 0 is taken as 1.
31       VALID   Entry valid.
=======  ======  ===================================================

TBL_PERM0 to TBL_PERM3
~~~~~~~~~~~~~~~~~~~~~~

Entry j (j = 0 to 3,779) is at region 4 + j / 1024 (integer division), word
j mod 1024, in bits [11:0]. It gives the DFT bin perm[j] that carries body
symbol j, counting the 36 SI symbols first and then the data symbols.

TBL_NR
~~~~~~

Entry c (c = 0 to 255) holds NR codeword c in bits [15:0].

TBL_LDPC0 and TBL_LDPC1
~~~~~~~~~~~~~~~~~~~~~~~

Entry i of rate r (0 for 0.4, 1 for 0.6, 2 for 0.8) is linear word r x 512 + i.
Linear words 0 to 1023 are in TBL_LDPC0 and 1024 to 1535 in TBL_LDPC1 (word
linear - 1024). The fields of an entry are listed below.

=======  ============  ============================================
Bits     Field         Description
=======  ============  ============================================
6:0      SHIFT         Circulant shift, 0 to 126.
13:8     COLUMN        Block column, 0 to 58.
16       LAYER_LAST    Last circulant of its layer.
17       RATE_LAST     Last entry of the rate.
=======  ============  ============================================

TBL_OUTER
~~~~~~~~~

The four words of TBL_OUTER are listed below. Their use is given in the outer
decoder specification.

====  ===========  =======  ==========================================================
Word  Name         Bits     Content
====  ===========  =======  ==========================================================
0     BCH_GEN      20:0     BCH generator polynomial, bit i the coefficient of x^i.
                            Degree 10 for t = 1 and 20 for t = 2.
1     GF_POLY      10:0     Primitive field polynomial of GF(2^10), bit i the
                            coefficient of x^i (bits 10 and 0 set).
2     SCR_POLY     23:0     Descrambler taps, bit i the coefficient of x^(i+1).
3     SCR_SEED     23:0     Descrambler state loaded at every LDPC codeword.
====  ===========  =======  ==========================================================

Words 0 to 3 reset to zero with rst_n, as TBL_RRC does, unlike the RAM
tables.
