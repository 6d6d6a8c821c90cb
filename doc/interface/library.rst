Library and scrub engine
========================

The library holds the few modules that every unit shares: the voted register,
the SECDED codec, the synchronizers, the clock gate, the one-port RAM and the
timebase. Units reach RAMs, clock gates and synchronizers only through these
wrappers, so a technology cell or macro can replace the model without any
change in the units. The scrub engine uses the voted register and the clock
gate and walks the configuration store.

Library modules
---------------

================= ============================================= =========================================================
Module            Ports                                         Behaviour
================= ============================================= =========================================================
``tk_tmr_reg``    ``clk rst_n en d q err``, ``#(W, RESET)``     Three copies and a majority voter, see below
``tk_secded_enc`` ``data code``, ``#(DATA_W)``                  ``code = {check, data}``
``tk_secded_dec`` ``code data corrected uncorrectable``         Combinational, see the table of outcomes
``tk_sync``       ``clk rst_n async_in sync_out sync_next``,    Two flops, ``sync_out`` follows the input two edges later
                  ``#(RESET)``                                  and ``sync_next`` is the first flop
``tk_sync_voted`` as ``tk_sync``                                Three ``tk_sync`` and a majority voter on each output
``tk_rst_sync``   ``clk rst_async_n rst_sync_n``                Three two-flop copies and a majority voter, asserts at
                                                                once, releases at the second rising edge
``tk_clk_gate``   ``clk en test_en gclk``                       Latch open while ``clk`` is low, ``gclk = clk & latch``
``tk_ram_1p``     ``clk en we addr wdata rdata``                One access a cycle, read data in the next cycle
``tk_timebase``   ``clk rst_n tb_all_tick_us tb_all_timestamp`` One-cycle tick every 80 cycles, 32-bit tick count
================= ============================================= =========================================================

``tk_ram_1p`` gives ``rdata`` in the cycle after a read (``en`` high, ``we``
low) and holds it through writes and idle cycles. Its storage has no reset.

An array of 64 words and 4,096 bits or more is built from SG13G2 one-port
SRAM macros (``RM_IHPSG13_1P_64x64_c2_bm_bist``, 64 words of 64 bits), one
for every 64 bits of the word, side by side. Smaller arrays are built from
flops. The layout flow refuses flop memories over 4,096 bits, and a macro
takes about a fifth of the area of the same bits in flops, so an array of
exactly 4,096 bits goes to a macro as well. A large array of another depth
stops elaboration. In this design only the large build's fault log (64 words
of 64 bits) is large enough, and it takes one macro. The small build's log
(16 words) stays in flops.

The wrapper drives the macro as follows:

============== ===============================================
Macro pin      Driven by
============== ===============================================
``A_CLK``      ``clk``
``A_MEN``      ``en``
``A_WEN``      ``we``
``A_REN``      ``!we``
``A_ADDR``     ``addr``
``A_DIN``      ``wdata``, zero above ``WIDTH``
``A_BM``       all ones, every write takes the whole word
``A_DLY``      1, as the data sheet recommends
``A_BIST_*``   0, the BIST port is unused
``A_DOUT``     ``rdata``, the bits above ``WIDTH`` unused
============== ===============================================

The macro reads in the cycle after ``en`` with ``we`` low and keeps its
output through writes and idle cycles, which is the wrapper's own behaviour,
so no register is added on the read path. Its clock-to-output delay is about
5.2 ns at the slow corner.

Simulation uses a model of the macro's port, written from the data sheet
(``dv/models``), which the testbench file lists name. Synthesis and layout take
the macro as a black box with its Liberty, LEF and GDS from the PDK. The model
stores the words in ``memory`` of each macro instance
(``u_ram.g_macro.g_bank[N].u_sram``), where the fault-log tests strike bits, and
the flop version keeps them in ``u_ram.g_flop.mem``. A control or address pin
that is unknown at a clock edge makes the output unknown, and for a write
also the addressed word (every word if the address is unknown).

The output of ``tk_rst_sync`` is the asynchronous clear of every flop of the
design, so its flops are voted like the other synchronizers. Each copy
(``g_copy[c].meta_q`` and ``.sync_q``, c = 0 to 2) is cleared by
``rst_async_n`` and loads 1 at every edge, and ``rst_sync_n`` is the
majority of the three ``sync_q``. An upset that clears one flop is outvoted
and gone within two edges, and one set while ``rst_async_n`` is low is
outvoted as well. The voter is a sum of the three pair terms, kept as nets
so that synthesis cannot restructure it. With two copies at 1 their own
term holds the output while the third flips, so the voter cannot glitch on
a single upset. Assertion and release move every copy the same way, so the
output only falls at an assertion and only rises at a release. A copy whose
first flop resolves late delays nothing, because the other two release at
the second edge.

The first ``tb_all_tick_us`` comes 80 cycles after reset is released, and
``tb_all_timestamp`` counts the ticks and wraps. The prescaler is a
``tk_tmr_reg``. The tick itself comes from a single flop behind it, and an
upset of that flop adds or drops one tick in every microsecond timer.

Voted register
--------------

Every copy loads ``d`` in a cycle with ``en`` high, and reloads the voted word
in a cycle with ``en`` low. The voted word is ``q`` and also feeds the owner's
next-state logic. An upset in one copy therefore never reaches ``q`` and is
gone after the next clock edge. ``err`` is high while the copies disagree,
which for a single upset is the one cycle between the upset and the next
edge. The copies are the variables ``copy0_q``, ``copy1_q`` and ``copy2_q``
of each instance, and a testbench injects an upset by forcing one of them to
a flipped value and releasing it before the next rising edge. Units OR the ``err`` flags of their voted registers into one registered
output, which the scrub engine counts.

Synthesis would merge the three copies, which have the same inputs, so each
carries a keep attribute. ``make synth`` reads the register record of the
netlist and fails if any copy bit was merged or removed.

SECDED code
-----------

The codec is a Hsiao code. Its check width is ``secded_check_w(DATA_W)``
from ``tk_pkg``, and the code word is ``{check, data}`` with the data in the
low bits.

======== ============ ===============
DATA_W   Check bits   Used for
======== ============ ===============
18       6            coefficients
32       7            configuration
57       7            fault log
======== ============ ===============

The column of data bit ``i`` in the parity-check matrix is the ``i``-th
check-width value of odd weight three or more, taken in order of weight and
then of value. Check bit ``k`` is the parity of the data bits whose column has
bit ``k`` set. For 57 data bits all 57 such columns of seven bits are used.

The decoder recomputes the check bits from the received data, and the
syndrome is their difference from the received check bits.

================================================ ============= ================= ==================
Syndrome                                         ``corrected`` ``uncorrectable`` ``data``
================================================ ============= ================= ==================
zero                                             0             0                 as received
equal to the column of data bit ``i``            1             0                 bit ``i`` inverted
one bit set (a check bit flipped)                1             0                 as received
any other value (two flips, or an unused column) 0             1                 as received
================================================ ============= ================= ==================

Every single flip is corrected and every double flip is flagged, which the
unit test checks exhaustively for all three widths.

Scrub engine
------------

The scrub engine walks the configuration store through its scrub port and
the fault log through protection's log scrub port. It names one word every
eight cycles, in this order, and then starts again:

================ ================ ================================= ==========
Scrub address    Words            Store                             Port
================ ================ ================================= ==========
0x00 to 0x1b     28               shadow registers                  cfg
0x20 to 0x3b     28               active registers                  cfg
0x40 to 0x47     8                coefficient bank 0                cfg
0x48 to 0x4f     8                coefficient bank 1                cfg
0 to 63 (or 15)  ``LOG_DEPTH``    fault log slots                   protect
================ ================ ================================= ==========

``scrub_cfg_req`` is high for one cycle with ``scrub_cfg_addr``, and the
engine reads ``cfg_scrub_rsp`` in the next cycle. For a log slot
``scrub_prot_req`` is high with ``scrub_prot_addr`` instead, and the engine
reads ``prot_scrub_rsp`` two cycles later, because the log's step holds its
RAM port for two cycles. A response with ``done`` high moves the walk to the
next word. A dropped step (``dropped`` high) or a response with neither flag
leaves the address as it is, so the same word is asked for again eight
cycles later. A pass of 136 words (88 in the small build) therefore takes
1,088 cycles (704) when nothing is dropped, and the 4,096-cycle bound of the
specification leaves room for 376 retries in one pass. The scrub unit test
(``make test``, ``scrub_walk``) drops 30 % of the steps and measured 1,650
cycles for its longest pass.

The walker address, with a flag for the log part of the walk, and the slot
timer are voted registers. The walker, the word counters and the CRC sit
behind ``tk_clk_gate``, whose registered enable ``scrub_gate_en`` is high in
the response cycle only, and also in the cycle after a ``clear_counters``
command. The gated logic therefore runs in one cycle of eight.

The engine reports in ``scrub_cfg_status``:

================= ======== ============================================================
Field             Width    Meaning
================= ======== ============================================================
``corrected``     16       words returned with ``corrected``, saturating
``uncorrectable`` 16       words returned with ``uncorrectable``, saturating
``tmr_counts``    8 x 4    rising edges of each unit's ``err`` flag, saturating at 15
``cfg_crc``       16       CRC of the active words, updated at the end of each walk over them
``pass_count``    16       completed passes, wrapping
================= ======== ============================================================

Nibble ``u`` of ``tmr_counts`` (bits ``4u+3`` to ``4u``) counts the unit
whose index is ``TMR_*`` in ``tk_pkg``. The TMR nibbles run on the free clock,
because a disagreement lasts one cycle. A ``clear_counters`` command clears
the nibbles in the next cycle and the other counts one cycle later.

The same ``cfg_crc`` leaves the engine as ``scrub_xs_crc`` for the
cross-strap state mirror, which compares it with the twin's.

``cfg_crc`` is CRC-16-CCITT with polynomial 0x1021, initial value 0xffff and
no final inversion, over the 28 corrected active words from 0x20 to 0x3b, each
taken most significant bit first. It equals the usual byte-wise CRC over the
words written big-endian. A commit in the middle of the walk over
the active words mixes old and new words for that one pass.

A word returned with ``uncorrectable`` raises one ``FLT_STORE_DED`` event in
the next cycle, with channel ``FAULT_CH_NONE``. Its value holds the store in
bits 15 to 14 (``STORE_CFG`` below scrub address 0x40, ``STORE_COEF`` from
0x40, ``STORE_LOG`` for a log slot) and the scrub address or the slot in bits
6 to 0. Bit 13 is always 0, because the engine
does not know which coefficient bank is active. The store's own event for the
same word carries that bit. A double error stays in the word, so it is
counted and reported again on every pass until the host rewrites the word.
