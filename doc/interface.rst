Sanibel-HBMC interface specification
====================================

Sanibel-HBMC (``sbm_top``) controls one HBM-class channel of two pseudo-channels (PC0 and PC1).
Each pseudo-channel has 32 data bits and 16 banks in four bank groups. Four AXI4 slave ports with
256-bit data feed a read queue and a write queue of 64 entries per pseudo-channel. A scheduler per
pseudo-channel issues up to one row command and two column commands per controller cycle on a
four-phase DFI-style interface, and an adaptive page policy keeps a page open only while the queues
hold more requests for it. Configuration and counters sit behind an APB4 slave.

This document specifies what is seen at the ports and registers of ``sbm_top``. The reference model,
the PHY/DRAM model and the top-level tests are written from it alone. Where the RTL and this document
disagree, this document decides which one is fixed.

Clock and reset
---------------

The block has one clock, ``clk``, at 360 MHz (2.78 ns). We call one period of ``clk`` a cycle. The
DRAM command clock CK runs at four times that rate (1.44 GHz, 0.694 ns), and the data pins move four
beats per CK (5.76 Gb/s). Phase k (0 to 3) of cycle t is CK 4t+k. Every DRAM timing value and timing
register is in CK.

There is one reset, ``rst_n``, active low. It is asserted asynchronously and released through a
two-flop synchronizer, so the logic leaves reset at the second rising edge of ``clk`` at which
``rst_n`` is sampled high. We call the cycle that starts at that edge the first cycle after reset.
The whole block is one clock domain, so a reset always resets all of it.

While the block is in reset:

- ``axi_awready``, ``axi_wready``, ``axi_arready``, ``axi_bvalid`` and ``axi_rvalid`` are low on
  every port, and no AXI transfer is accepted.
- ``apb_pready`` is low.
- ``dfi_reset_n``, ``dfi_cke`` and ``dfi_init_start`` are low, every ``dfi_row_cmd`` is ROW_NOP,
  every ``dfi_col_cmd`` is COL_NOP and every ``dfi_wrdata_en`` is low.
- ``dfi_rddata_valid``, ``dfi_rddata`` and ``dfi_rddata_ecc`` are ignored.
- ``irq`` is low.
- ECC_CTRL.EN and the ECC mode bit of the init table take the value of ``ecc_enable``.

Reset discards all queued and in-flight work. An AXI transaction accepted before reset gets no
response, so the testbench resets its masters together with the block. Because ``dfi_reset_n`` goes
low, the DRAM loses its state: every bank, the mode registers, any command in progress and the stored
data. The PHY model drops read data of commands issued before ``dfi_reset_n`` fell, and the DRAM
model clears its store, so a byte never written since the last reset reads as zero.

After reset:

- APB is ready in the first cycle after reset. An APB transfer may have its setup phase in that cycle
  and completes in its access phase with no wait state.
- The AXI ports accept nothing until initialization completes (STATUS.INIT_DONE). A master may
  assert AWVALID, WVALID or ARVALID in the first cycle after reset and hold it, and the transfer is
  accepted once the ports open.
- ``dfi_reset_n`` stays low until initialization is started, by a write of CTRL.INIT_START or by
  ``init_auto_start`` being high in any cycle after reset. The init sequence is described under
  Initialization.

Top ports
---------

Signals of the four AXI ports are packed arrays indexed by port (``axi_arvalid[p]``). DFI command
signals are indexed by phase, DFI data signals by pseudo-channel and phase. Directions are seen from
``sbm_top``.

=============================================  ===========  ======  ======================================================================
Port                                           Width        Dir     Meaning
=============================================  ===========  ======  ======================================================================
``clk``                                        1            in      Controller clock, 360 MHz
``rst_n``                                      1            in      Asynchronous reset, active low
``init_auto_start``                            1            in      High after reset starts initialization without a register write
``ecc_enable``                                 1            in      Static, reset value of ECC_CTRL.EN (see SEC-DED)
``irq``                                        1            out     Interrupt, high while an enabled ECC_STATUS or RH_STATUS bit is set
``axi_aw{valid,ready}``                        4 x 1        in/out  Write address handshake
``axi_awid``                                   4 x 6        in      Write ID
``axi_awaddr``                                 4 x 32       in      Byte address of the first beat
``axi_awlen``                                  4 x 8        in      Beats minus one
``axi_awsize``                                 4 x 3        in      Bytes per beat, log2 (0 to 5 supported)
``axi_awburst``                                4 x 2        in      FIXED 0, INCR 1, WRAP 2
``axi_awlock``                                 4 x 1        in      Exclusive access, treated as normal
``axi_awqos``                                  4 x 4        in      Quality of service, compared with PORT_QOS.QOS_HIGH
``axi_w{valid,ready}``                         4 x 1        in/out  Write data handshake
``axi_wdata``                                  4 x 256      in      Write data, byte lane j is bits 8j+7 to 8j
``axi_wstrb``                                  4 x 32       in      Byte strobes, 1 = byte is written
``axi_wlast``                                  4 x 1        in      Last beat, not checked (the beat count comes from AWLEN)
``axi_b{valid,ready}``                         4 x 1        out/in  Write response handshake
``axi_bid``                                    4 x 6        out     Write response ID
``axi_bresp``                                  4 x 2        out     OKAY, SLVERR or DECERR
``axi_ar{valid,ready}``                        4 x 1        in/out  Read address handshake
``axi_arid``                                   4 x 6        in      As on AW
``axi_araddr``                                 4 x 32       in      As on AW
``axi_arlen``                                  4 x 8        in      As on AW
``axi_arsize``                                 4 x 3        in      As on AW
``axi_arburst``                                4 x 2        in      As on AW
``axi_arlock``                                 4 x 1        in      As on AW
``axi_arqos``                                  4 x 4        in      As on AW
``axi_r{valid,ready}``                         4 x 1        out/in  Read data handshake
``axi_rid``                                    4 x 6        out     Read ID
``axi_rdata``                                  4 x 256      out     The whole 32-byte block of the beat, byte lane j is block byte j
``axi_rresp``                                  4 x 2        out     OKAY, SLVERR or DECERR
``axi_rlast``                                  4 x 1        out     Last beat of the burst
``port_urgent``                                4            in      Port p is urgent while bit p is high
``apb_psel``, ``apb_penable``, ``apb_pwrite``  1 each       in      APB4 control
``apb_paddr``                                  12           in      Byte address of a 32-bit register, bits 1 to 0 ignored
``apb_pwdata``                                 32           in      Write data
``apb_pstrb``                                  4            in      Ignored, every write writes the whole register
``apb_pready``                                 1            out     High in every access phase out of reset
``apb_prdata``                                 32           out     Read data, valid in the access phase
``apb_pslverr``                                1            out     Error response, valid in the access phase
``dfi_reset_n``                                1            out     DRAM reset, active low
``dfi_cke``                                    1            out     Clock enable of the channel, one level per cycle
``dfi_init_start``                             1            out     Asks the PHY to initialize
``dfi_init_complete``                          1            in      PHY initialized
``dfi_row_cmd``                                4 x 4        out     Row command per phase (row_cmd_e)
``dfi_row_bank``                               4 x 4        out     Bank {bank group, bank} of a row command, mode register number for MRS
``dfi_row_addr``                               4 x 15       out     Row for ACT and RFM, opcode for MRS
``dfi_col_cmd``                                4 x 2        out     Column command per phase (col_cmd_e)
``dfi_col_bank``                               4 x 4        out     Bank {bank group, bank} of a column command
``dfi_col_addr``                               4 x 5        out     Column, in units of 32 bytes
``dfi_col_ap``                                 4            out     Auto-precharge with the column command
``dfi_wrdata_en``                              2 x 4        out     Write data valid per pseudo-channel and phase
``dfi_wrdata``                                 2 x 4 x 128  out     Write data per pseudo-channel and phase
``dfi_wrdata_mask``                            2 x 4 x 16   out     Write byte mask, 1 = byte is not written
``dfi_rddata_valid``                           2 x 4        in      Read data valid per pseudo-channel and phase
``dfi_rddata``                                 2 x 4 x 128  in      Read data per pseudo-channel and phase
``dfi_rddata_ecc``                             2 x 4 x 16   in      Check bits of the read data per pseudo-channel and phase
=============================================  ===========  ======  ======================================================================

DFI-style interface
-------------------

Every DFI output is registered, and one cycle of the interface carries four phases. A command on
``dfi_row_cmd[k]`` or ``dfi_col_cmd[k]`` in cycle t is issued at CK 4t+k. Data on
``dfi_wrdata[c][k]`` or ``dfi_rddata[c][k]`` in cycle t belongs to CK 4t+k of pseudo-channel c. A
field of a slot that carries NOP has no meaning.

Phases
~~~~~~

The two pseudo-channels share the channel's row and column command buses, so each has fixed phases.

=====  ===========  ==============  ============================
Phase  Row command  Column command  Power command
=====  ===========  ==============  ============================
0      PC0          PC0, slot 0     PDE, PDX, SRE, SRX (channel)
1      always NOP   PC1, slot 0
2      PC1          PC0, slot 1
3      always NOP   PC1, slot 1
=====  ===========  ==============  ============================

The pseudo-channel of a command is therefore known from its phase: a row command at phase 0 is for
PC0 and at phase 2 for PC1, and a column command at phase k is for PC (k mod 2). ROW_PDE, ROW_PDX,
ROW_SRE and ROW_SRX act on the whole channel and are only placed at phase 0, with every other slot of
that cycle NOP.

Command encodings
~~~~~~~~~~~~~~~~~

.. table:: Row commands (``row_cmd_e``)

   =========  =====  ===============================  =======================================================
   Name       Value  Fields used                      Effect
   =========  =====  ===============================  =======================================================
   ROW_NOP    0                                       None
   ROW_ACT    1      bank, row                        Opens the row in the bank
   ROW_PRE    2      bank                             Closes the bank
   ROW_PREA   3                                       Closes every open bank of the pseudo-channel
   ROW_REFPB  4      bank                             Per-bank refresh of an idle bank
   ROW_REFAB  5                                       All-bank refresh of the pseudo-channel, every bank idle
   ROW_MRS    6      bank = MR number, addr = opcode  Mode register set, every bank idle
   ROW_PDE    7                                       Power-down entry (channel)
   ROW_PDX    8                                       Power-down exit (channel)
   ROW_SRE    9                                       Self-refresh entry (channel)
   ROW_SRX    10                                      Self-refresh exit (channel)
   ROW_RFM    11     bank, row                        Refresh management of an idle bank around the named row
   =========  =====  ===============================  =======================================================

Values 12 to 15 are never driven.

.. table:: Column commands (``col_cmd_e``)

   =======  =====  =============  =========================================================
   Name     Value  Fields used    Effect
   =======  =====  =============  =========================================================
   COL_NOP  0                     None
   COL_RD   1      bank, col, ap  Reads 32 bytes (BL8) from the open row
   COL_WR   2      bank, col, ap  Writes 32 bytes (BL8) to the open row under the byte mask
   =======  =====  =============  =========================================================

Value 3 is never driven. With ``dfi_col_ap`` set the bank precharges on its own once the command
allows it (see Auto-precharge below).

Write data
~~~~~~~~~~

A COL_WR of pseudo-channel c at CK n has its data at CK n+WL and n+WL+1 on ``dfi_wrdata[c]``, with
``dfi_wrdata_en[c]`` high in both phases. Block bytes 0 to 15 go at CK n+WL and bytes 16 to 31 at
CK n+WL+1. Within a phase, block byte 16h+i is bits 8i+7 to 8i of the data and bit i of
``dfi_wrdata_mask``. A mask bit of 1 means the byte is not written. The phases need not fall in one
cycle. ``dfi_wrdata_en`` is low in every phase that carries no write data, and the data and mask of
such a phase have no meaning.

A write whose AXI strobes are all zero is still issued, with every mask bit set.

Read data
~~~~~~~~~

A COL_RD of pseudo-channel c at CK n returns its 32 bytes on ``dfi_rddata[c]`` at CK n+RL+D and
n+RL+D+1 with ``dfi_rddata_valid[c]`` high in both phases, bytes 0 to 15 first, in the same byte
placement as write data. D is a delay of the PHY model, at least 0, fixed from one reset to the next.
The controller matches read data to reads by order only, never by time: on each pseudo-channel the
2k-th and (2k+1)-th valid phases after reset are the two halves of the k-th COL_RD after reset. The
PHY model keeps read data in command order and never raises ``dfi_rddata_valid`` for a phase that
belongs to no read. The controller takes read data in every phase and never stalls it. At most 64
reads are outstanding per pseudo-channel.

Check-bit lanes
~~~~~~~~~~~~~~~

With ECC_CTRL.EN set, every write writes all 32 bytes and ``dfi_wrdata_mask`` carries check bits
instead of a byte mask. Bits 7 to 0 of ``dfi_wrdata_mask[c][k]`` are the check bits of data bits
63 to 0 of the phase, and bits 15 to 8 those of data bits 127 to 64. Block word w (bytes 8w to
8w+7) therefore has its check bits in the first phase of the burst for words 0 and 1 and in the
second for words 2 and 3, in the low half for even w. ``dfi_rddata_ecc`` returns them on reads in
the same placement, valid where ``dfi_rddata_valid`` is high. The code is given under SEC-DED.

With EN clear, ``dfi_wrdata_mask`` is the byte mask described above and ``dfi_rddata_ecc`` is
ignored.

Initialization handshake
~~~~~~~~~~~~~~~~~~~~~~~~

Once initialization is started, ``dfi_reset_n`` and ``dfi_init_start`` go high in the same cycle.
``dfi_init_start`` falls in the cycle after the first cycle in which ``dfi_init_complete`` is high. The PHY
model raises ``dfi_init_complete`` any number of cycles after ``dfi_init_start`` and holds it high
until the next reset. The controller then raises ``dfi_cke``, waits at least tXS, and runs the init
table (see Initialization). No command other than NOP is issued before ``dfi_cke`` rises.

Clock enable and power commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dfi_cke`` is one level per cycle for the whole channel. It falls in the cycle that carries ROW_PDE
or ROW_SRE and rises in the cycle that carries ROW_PDX or ROW_SRX (and once after the init handshake).
Apart from the PDE or SRE command in the cycle where it falls, every slot of every phase is NOP and
``dfi_wrdata_en`` is low while ``dfi_cke`` is low.

Power-down and self-refresh are entered only with every bank of both pseudo-channels idle (precharged
with tRP met, no refresh or RFM in progress) and no write data or read data outstanding. A power-down
requested with pages open first closes them. The DRAM model flags:

- PDE or SRE with a bank open or precharging, a refresh in progress or data outstanding,
- PDX less than tCKE after PDE, SRX less than tCKE after SRE,
- any command less than tXP after PDX, and any command less than tXS after SRX,
- PDX without a preceding PDE, SRX without a preceding SRE, or any command other than the matching
  exit while ``dfi_cke`` is low.

The DRAM performs its own refresh while in self-refresh and none in power-down.

DRAM rules
~~~~~~~~~~

The controller obeys the rules below and the DRAM model checks every one of them, per
pseudo-channel, with the timing registers as programmed. The two pseudo-channels are independent
except for the channel-wide power commands and ``dfi_cke``. Bank b is {bank group, bank}, and two
banks are in the same bank group when their upper two bits are equal. A suffix _S applies between
different bank groups and _L within one bank group.

A bank is in one of four states:

===========  ====================================================================================
State        Meaning
===========  ====================================================================================
Idle         Precharged. ACT, REFPB, RFM, and (with every bank idle) REFAB, MRS, PDE and SRE are legal
Active(row)  Row open. RD, WR (to that row) and PRE are legal once their timing is met
Precharging  After PRE, PREA or an auto-precharge, until tRP has passed, then Idle
Refreshing   After REFPB (tRFCpb), REFAB (tRFCab) or RFM (tRFM), then Idle
===========  ====================================================================================

A column command to a bank that is not Active, an ACT to a bank that is not Idle, a PRE to a bank that
is not Active, a REFPB or RFM to a bank that is not Idle, and a REFAB or MRS with any bank not Idle
are errors. PREA is placed only when no bank is Precharging or Refreshing. It closes every Active bank
and leaves Idle banks alone, and each bank it closes must meet the PRE rules below.

Auto-precharge
   A column with ap set closes its bank at an internal precharge point P. For RD at CK n,
   P = max(n + tRTP, a + tRAS). For WR at CK n, P = max(n + WL + 2 + tWR, a + tRAS). Here a is the CK of
   the ACT that opened the row. The bank is Precharging from the column on, and Idle at P + tRP. No
   command may address the bank between the column and P + tRP.

Timing parameters, each the minimum distance in CK from the first command to the second:

=========  ===============================================================  ================================
Parameter  First command, second command                                    Scope
=========  ===============================================================  ================================
tRCD       ACT, then RD or WR                                               same bank
tRP        PRE, PREA or auto-precharge point P, then ACT, REFPB, REFAB      same bank (REFAB: every bank)
           or RFM
tRAS       ACT, then PRE (also the point P of an auto-precharge, and PREA)  same bank
tRC        ACT, then ACT or RFM                                             same bank
tRRD_S     ACT, REFPB or RFM, then ACT, REFPB or RFM                        different bank groups
tRRD_L     ACT, REFPB or RFM, then ACT, REFPB or RFM                        different banks, same bank group
tFAW       first of any four ACT, REFPB or RFM, then a fifth                pseudo-channel
tCCD_S     RD or WR, then RD or WR                                          different bank groups
tCCD_L     RD or WR, then RD or WR                                          same bank group
tWTR_S     end of write data (WR CK + WL + 2), then RD                      different bank groups
tWTR_L     end of write data (WR CK + WL + 2), then RD                      same bank group
tRTP       RD, then PRE or PREA                                             same bank
tWR        end of write data (WR CK + WL + 2), then PRE or PREA             same bank
tRTW       RD, then WR                                                      pseudo-channel, any banks
RL         RD, then its first read data phase (at the earliest)             command
WL         WR, then its first write data phase (exactly)                    command
tREFI      refresh schedule (see Refresh)                                   pseudo-channel
tRFCab     REFAB, then any command                                          pseudo-channel
tRFCpb     REFPB, then ACT or REFPB                                         same bank
tRFM       RFM, then ACT, REFPB or RFM                                      same bank
tXP        PDX, then any command                                            channel
tXS        SRX (or ``dfi_cke`` rising at init), then any command            channel
tCKE       PDE, then PDX, and SRE, then SRX                                 channel
tMRD       MRS, then any command                                            pseudo-channel
=========  ===============================================================  ================================

REFPB and RFM count as activates for tRRD_S, tRRD_L and tFAW. Unlike REFPB, an RFM is checked
against tRC from the last ACT to its bank. tCCD applies between reads, between writes
and between a read and a write in either order, in addition to tRTW and tWTR. A write's data phases
and a read's data phases of one pseudo-channel never overlap when tRTW and tWTR are programmed
consistently with RL and WL (the default set is). The DRAM model also flags a column whose data
phases overlap those of another column of the same pseudo-channel.

The DRAM model checks refresh debt as described under Refresh and flags a command of any kind while
``dfi_reset_n`` is low, before ``dfi_cke`` first rises, or at a phase not assigned to its command
type.

Row disturbance
~~~~~~~~~~~~~~~

With RH_CTRL.EN set, the DRAM model also checks that no row is disturbed past a bound that the
row-hammer protection guarantees (see Row-hammer protection). It keeps, per pseudo-channel and
bank, a refresh counter and a disturbance count for every row (0 to 32767, as on
``dfi_row_addr``):

- Each refresh of a bank (a REFPB to it, or a REFAB, those of the init table included) refreshes
  the next 4 rows of that bank. The counter starts at row 0 after DRAM reset and wraps after row
  32767, so one pass takes 8192 refreshes, one refresh window of 8192 tREFI at the nominal rate.
- An RFM that names row r refreshes the rows r-2 to r+2 that exist (a blast radius of 2). It does
  not move the refresh counter.
- Self-refresh refreshes no row in the model. The device does refresh itself then, so leaving
  it out only makes the check stricter.
- An ACT to row r adds one to the disturbance count of every existing row at distance 1 or 2 from
  r. A refresh of a row clears its count, and DRAM reset clears every count.

The fourth invariant is the disturbance bound. A row v whose last refresh (by the counter, by an
RFM within distance 2, or DRAM reset) was e CK ago has received at most

    B(e) = 4 x ((T - 1) x K(e) + 1),    K(e) = 2 + floor(e / (4 x floor(W x tREFI / 4)))

neighbour activates, with T = RH_THRESHOLD and W = RH_WINDOW. The model checks it at every ACT for
each count that the ACT raises, with e taken from the CK of the refresh command, or of the first
CK with ``dfi_reset_n`` high, to the CK of the ACT.

The bound follows from the tracker. Row v has at most four aggressors, the rows at distance 1 and
2. Take one of them, a. Within a window, the estimate of a is at least its ACTs since the later of
the window start and its last mitigation, so its T-th such ACT owes a mitigation at the latest.
From then on its bank takes no ACT until the RFM of a, and that RFM refreshes v. Since v was last
refreshed, a has therefore had at most T - 1 ACTs in each window that the interval touches, plus
one ACT whose RFM has not yet been sent. Every window is at least floor(W x tREFI / 4) cycles long,
so an interval of e CK touches at most K(e) windows, and summing over the four aggressors gives
B(e). Counting ACTs by the cycle in which they are chosen moves every window boundary at the DFI by
the same number of cycles, which changes neither argument.

The refresh postponement sets how large e grows in normal operation. The counter refreshes row v
once in every 8192 refreshes of its bank. Write P for POSTPONE_LIMIT and U for PULLIN_LIMIT. With
the refresh debt between -U - 1 and P, the n-th refresh of a pseudo-channel after T0 falls between
T0 + (n - U - 1) x I and T0 + (n + P + 1) x I, and each bank has one refresh in every round of 16.
Two refreshes of one row are therefore less than (16 x 8193 - 1 + P + U + 2) x I apart, which is
46,016,451 CK with the default registers (I = 351 CK). In all-bank mode the figure is (8192 + P + U + 2) x tREFI = 46,084,896 CK. Both are just over one
window of 8192 x 5616 = 46,006,272 CK, so K = 3, and at the defaults a row receives at most
B = 4 x (3 x 10,499 + 1) = 125,992 neighbour activates between two refreshes of its own. Time in
self-refresh makes e larger and the bound looser, but the model still checks B(e).

Default timing set
------------------

Every timing parameter is a register (TIMING[i], see Registers) and resets to the default set below,
chosen for a 1.44 GHz HBM-class device. The PHY/DRAM model of the testbench checks with the same set,
read from the same table (``TIMING_DEFAULT`` in the package), or with the values a test programs.

==  =========  ====  ======  ==================  ==================================================
i   Parameter  CK    ns      Supported           Note
==  =========  ====  ======  ==================  ==================================================
0   tRCD       20    13.89   1 to 255
1   tRP        20    13.89   1 to 255
2   tRAS       48    33.33   1 to 255
3   tRC        68    47.22   1 to 255
4   tRRD_S     4     2.78    1 to 255
5   tRRD_L     6     4.17    1 to 255
6   tFAW       24    16.67   1 to 255
7   tCCD_S     2     1.39    2 to 255            A burst takes two CK
8   tCCD_L     4     2.78    tCCD_S to 255
9   tWTR_S     4     2.78    0 to 255            From the end of write data
10  tWTR_L     12    8.33    0 to 255            From the end of write data
11  tRTP       8     5.56    1 to 255
12  tWR        24    16.67   0 to 255            From the end of write data
13  RL         24    16.67   2 to 63
14  WL         8     5.56    2 to 31
15  tRTW       20    13.89   0 to 255            At least RL + 2 - WL, so read data and write data never
                                                    meet on the pins
16  tREFI      5616  3900    1024 to 65535       Per-bank interval is tREFI/16 = 351 CK
17  tRFCab     504   350.0   1 to tREFI/2
18  tRFCpb     230   159.72  1 to 1023
19  tXP        12    8.33    1 to 255
20  tXS        520   361.11  1 to 1023
21  tCKE       8     5.56    1 to 255
22  tMRD       12    8.33    1 to 255
23  tRFM       230   159.72  1 to 1023           RFM, then the bank is Refreshing
==  =========  ====  ======  ==================  ==================================================

A timing register holds 8 bits, except tREFI (16 bits) and tRFCab, tRFCpb, tXS and tRFM (10 bits).
Higher bits of a write are dropped. A value outside the supported range is stored without error, but
the controller is only specified, and only tested, inside it. tREFI/16 is tREFI shifted right by
four. The timing registers can only be written before initialization starts, so the set never
changes while the DRAM is in use.

Address map
-----------

The DRAM address of a 32-byte block comes from the block address a = byte address bits [29:5]
(25 bits, a[0] is byte address bit 5). Byte address bits [4:0] select a byte within the block. Each of
the 25 DRAM address fields takes one bit of a, chosen by a 5-bit select (0 to 24) in the MAP_SEL
registers:

- pc (1 bit),
- bank group bg[1:0],
- bank ba[1:0],
- column col[4:0] (32 columns of 32 bytes, a 1 KB page),
- row row[14:0] (32K rows).

With MAP_CTRL.HASH_EN set, the bank address is then folded with the row. For bank bit i (0 ba[0],
1 ba[1], 2 bg[0], 3 bg[1])::

    bit_i = selected bit XOR parity(row AND MAP_HASH[i])

The row, column and pc are not hashed. The bank number on the DFI is {bg[1:0], ba[1:0]} after the
hash. The map should be a permutation of the 25 bits, so that every block has its own DRAM location.
A map that selects one bit twice is accepted, and blocks then alias exactly as the map says. The DRAM
model stores by (pc, bank, row, column), so the reference model applies the same map to predict
aliasing, and tests use permutations unless they test aliasing.

The default map (``ADDR_MAP_DEFAULT``) puts consecutive blocks on alternating pseudo-channels and
the column directly above them, followed by the bank group and the bank:

=========  ==================  =================
Field      Block address bits  Byte address bits
=========  ==================  =================
pc         a[0]                [5]
col[4:0]   a[5:1]              [10:6]
bg[1:0]    a[7:6]              [12:11]
ba[1:0]    a[9:8]              [14:13]
row[14:0]  a[24:10]            [29:15]
=========  ==================  =================

HASH_EN resets to 1 with a mask of 0x7FFF on ba[1] alone, so streams whose rows differ in an odd
number of bits use different banks, and the bank groups are not hashed. A 256-byte aligned burst gives one page in each pseudo-channel four
columns, and an aligned 2 KB run reads that page whole (32 columns). The next 2 KB go to the next
bank group, and the bank moves on every 8 KB.

The channel holds 1 GiB. Any access with byte address bit 31 or 30 set is a decode error (DECERR, see
AXI behaviour) and reaches no queue. The map registers can only be written before initialization
starts, so every queued request was decoded with the map in force.

Choice of the default map
~~~~~~~~~~~~~~~~~~~~~~~~~

The map is chosen for the streaming workload of target 1 and must also meet targets 2 and 3. At 85%
a pseudo-channel carries 1.7 column commands per cycle, so each port takes 0.425 columns per cycle
from each pseudo-channel. A port has at most 32 read beats (four bursts) outstanding.

- Columns per activation. tFAW (24 CK) allows four activates per 6 cycles in a pseudo-channel, so a
  page must serve at least 1.7 x 1.5 = 2.6 columns per activation on average. Reopening a page costs
  its bank tRC (68 CK, 17 cycles), which is why a page must stay open from one burst of its stream
  to the next.
- Bank groups. A bank group takes at most one column per cycle (tCCD_L, 4 CK), and the two columns
  of a cycle must be in different bank groups and come from different ports. So in every cycle at
  least two bank groups of each pseudo-channel need a ready read, from two ports. tRRD_L (6 CK)
  allows 0.67 activates per bank group per cycle and does not bind.
- Queued hits per open page. The adaptive policy closes a page with its last queued hit, so a page
  stays open only while the queues hold further hits for it. The read queue holds 64 entries per
  pseudo-channel.

We measured the candidates below with the workloads of section Performance targets unchanged. Each
was written into MAP_SEL, MAP_HASH and MAP_CTRL before initialization by options of the top-level
harness (``+map_sel``, ``+map_hash`` and ``+map_ctrl``), and ran in ``perf_stream``,
``perf_locality`` and ``perf_random`` on seed 1, with the harness that ``make test`` builds. These
runs, and those of the folds and of map 9 below, were made on an earlier tree, before the refresh
target passed over wanted banks and with a window a few cycles from the one now used, so they
compare with each other rather than with the per-seed figures further down. Every candidate keeps
pc at a[0] and the row at a[24:10]:

===  =====================================================================================
Map  Column, bank group and bank selects
===  =====================================================================================
1    col[2:0] a[3:1], bg[0] a[4], col[4:3] a[6:5], bg[1] a[7], ba a[9:8] (previous default)
2    bg[0] a[1], col a[6:2], bg[1] a[7], ba a[9:8]
3    bg a[2:1], col a[7:3], ba a[9:8]
4    col[0] a[1], bg[0] a[2], col[4:1] a[6:3], bg[1] a[7], ba a[9:8]
5    bg[0] a[1], col a[6:2], ba a[8:7], bg[1] a[9]
6    col[1:0] a[2:1], bg[0] a[3], col[4:2] a[6:4], bg[1] a[7], ba a[9:8]
7    col[3:0] a[4:1], bg[0] a[5], col[4] a[6], bg[1] a[7], ba a[9:8]
8    col a[5:1], bg a[7:6], ba a[9:8] (default)
9    col a[5:1], ba[0] a[6], bg a[8:7], ba[1] a[9]
===  =====================================================================================

Map 2 is the one in which consecutive blocks of a pseudo-channel alternate between two bank groups,
with the column directly above. A hash "on" uses the masks 0x1111, 0x2222, 0x4444 and 0x0888 on
ba[0], ba[1], bg[0] and bg[1] (the reset values of the previous default) with HASH_EN set, "bg" and
"ba" keep only the masks of those bits, and "ba[1]" is the mask 0x7FFF on ba[1] alone. "ba[1],
upper ba[0]" and "ba[1], upper bg[0]" add the mask 0x7F00 on ba[0] or on bg[0]. Row bits [14:8]
change once in 8 MB of a stream, so these two folds are fixed for each stream over a run.
Busy is the share of DFI data phases, columns are per pseudo-channel and cycle (the lower of the
two), activates are per read beat, and reopening activates are split into those inside a pair of
bursts and those across pairs (section Idle data phases). The idle shares are those of PC0 and PC1.
Targets 2 and 3 were not run for every hash variant:

===  ======  ======  =======  ======  =============  ===========  ===========  ========  ==========  ========
Map  Hash    Busy    Columns  ACT     Reopening,     tCCD_L idle  tRCD idle    Target 2  Target 2    Target 3
                              /beat   inside/across                            ACT       throughput
===  ======  ======  =======  ======  =============  ===========  ===========  ========  ==========  ========
1    on      80.24%  1.605    0.136   757/4,410      12.6/12.2%   5.7/5.5%     38.0%     2.48        100.02%
1    off     88.76%  1.775    0.134   759/6,524      9.1/8.5%     1.5/1.4%     not run   not run     not run
1    bg      86.50%  1.730    0.134   728/5,775      9.7/9.4%     2.7/2.5%     not run   not run     not run
1    ba      79.44%  1.589    0.139   900/4,452      13.7/13.2%   5.3/5.3%     not run   not run     not run
2    on      67.71%  1.354    0.203   4,390/2,846    14.4/12.4%   13.2/14.4%   38.3%     2.46        100.05%
2    off     66.49%  1.329    0.204   4,233/2,932    14.8/12.5%   13.7/15.5%   not run   not run     not run
3    on      53.55%  1.071    0.439   5,466/5,357    15.3/12.6%   25.1/26.3%   37.9%     2.50        100.04%
4    on      70.21%  1.404    0.196   4,251/2,947    14.8/12.5%   11.8/13.3%   38.1%     2.57        100.05%
5    on      66.76%  1.335    0.200   4,000/2,606    14.1/12.8%   13.2/14.5%   38.4%     2.48        99.92%
6    on      70.92%  1.417    0.205   133/7,464      16.3/14.7%   11.1/11.6%   38.4%     2.46        99.97%
7    on      74.16%  1.482    0.101   1,260/1,821    14.3/13.3%   8.1/8.7%     38.5%     2.55        100.01%
7    off     85.46%  1.709    0.086   951/2,109      10.2/9.9%    2.9/2.6%     not run   not run     not run
8    on      72.90%  1.458    0.083   1,630/870      15.0/14.5%   8.6/8.7%     37.6%     2.59        99.97%
8    ba      87.51%  1.750    0.056   1,029/571      not run      not run      38.0%     2.39        99.94%
8    ba[1]   89.78%  1.796    0.054   901/657        6.7/6.6%     2.2/2.0%     38.3%     2.36        99.98%
8    off     91.83%  1.837    0.049   822/466        5.4/5.3%     1.6/1.5%     38.2%     2.43        99.97%
9    ba[1]   82.95%  1.659    0.066   1,279/850      10.6/10.5%   4.4/4.1%     38.4%     2.34        100.06%
===  ======  ======  =======  ======  =============  ===========  ===========  ========  ==========  ========

With map 8 and the ba[1] mask, the two folds from the upper row bits gave:

==================  ======  =======  ======  =============  ===========  ===========  ========  ==========  ========
Added fold          Busy    Columns  ACT     Reopening,     tCCD_L idle  tRCD idle    Target 2  Target 2    Target 3
                                     /beat   inside/across                            ACT       throughput
==================  ======  =======  ======  =============  ===========  ===========  ========  ==========  ========
upper ba[0]         88.99%  1.780    0.057   1,051/731      6.9/6.4%     2.6/2.7%     38.2%     2.51        100.06%
upper bg[0]         81.29%  1.626    0.067   1,266/806      11.2/10.9%   5.0/4.9%     38.3%     2.53        99.98%
==================  ======  =======  ======  =============  ===========  ===========  ========  ==========  ========

Three things decide the result:

- A port's queued reads must stay on few pages. Under the cap a port holds about eight queued beats,
  and a page closes with its last queued hit unless a beat for it is already pending at the port.
  Maps 2 to 5 spread a burst over two or more pages per pseudo-channel, so each page gets two beats
  of a burst or fewer and closes before the next burst's AR arrives. Their reopening activates rise
  to between 6,600 and 10,800, and for maps 2, 4 and 5 about 60% of them are inside a pair of
  bursts. Map 6 alternates bank groups burst by burst, and a page that comes back two bursts later
  is reopened across pairs.
- A page should come back in the next burst of its stream. Map 1 leaves a page after 512 bytes and
  comes back to it 1 KB later, the whole window of a port, which gives 4,410 reopening activates
  across pairs. Maps 7 and 8 keep the page for the next 1 KB or 2 KB of the stream, and the
  lookahead covers the gap between its bursts.
- The hash must not change the bank distance between streams. Without the hash the bank of a stream
  comes from its address bits alone, so streams with 4 KB aligned bases that advance at the same
  rate keep a fixed distance in banks and bank groups. The hash XORs each bank bit with a row parity
  of its own stream, so two streams meet in one bank group for some steps, and their order changes
  again at every row crossing. With map 8 the hash costs 19 points, as tCCD_L and tRCD.

Map 8 keeps each port on one page per pseudo-channel for eight bursts, which gives the fewest
activates (0.049 per beat without the hash). On further seeds of ``perf_stream``, run with the same
harness outside ``make test``, it gave:

=======================  ========================================================
Map and hash             DFI data phases busy, seeds 2 to 8
=======================  ========================================================
8, off                   92.32%, 89.22%, 93.16%, 88.47%, 92.11%, 90.68%, 91.47%
8, ba                    80.07%, 87.36% (seeds 2 and 3)
1, off                   83.91%, 89.34%, 82.42%, 89.91% (seeds 2 to 5)
1, on                    80.18%, 79.30%, 80.40%, 79.55% (seeds 2 to 5)
=======================  ========================================================

Without any hash, streams whose bases differ only in row bits use the same banks in the same order
and conflict at every step, which is the case the hash exists for. The default is therefore map 8
with the mask 0x7FFF on ba[1] alone. It puts streams whose rows differ in an odd number of bits in
different banks and leaves the bank groups of every stream in their fixed order. It meets targets
2 and 3 on seed 1, and target 1 on each of its 65 seeds at every start measured (below). Hashing both bank bits (``ba``) met
target 1 on seeds 1 and 3 but not on seed 2, and the full hash costs 19 points. Traffic of many
streams from row-aligned bases can take the full hash at that cost.

Target 1 is measured on seeds 1 to 64 and 88498. ``make regress`` runs ``perf_stream`` on each of
them at its default start, where the first AR handshake falls in the cycle after the STATUS read that
first returns INIT_DONE. The harness polls STATUS every 10 cycles, so that handshake comes k = 2 to
11 cycles after the cycle that holds T0 (section Refresh), and the table gives k for each seed.
Busy is the share of DFI data phases, columns are per pseudo-channel and cycle (the lower of the
two), and the latency is the loaded mean from AR to R in cycles:

=====  ==  ======  =======  =======  =====  ==  ======  =======  =======  =====  ==  ======  =======  =======
Seed   k   Busy    Columns  Latency  Seed   k   Busy    Columns  Latency  Seed   k   Busy    Columns  Latency
=====  ==  ======  =======  =======  =====  ==  ======  =======  =======  =====  ==  ======  =======  =======
1      4   98.74%  1.975    27.9     23     5   92.48%  1.850    30.0     45     10  98.96%  1.979    27.8
2      3   98.36%  1.967    28.0     24     5   90.25%  1.805    30.8     46     8   95.88%  1.917    28.8
3      7   98.52%  1.970    27.9     25     2   97.66%  1.953    28.2     47     6   90.15%  1.803    30.9
4      2   96.00%  1.920    28.8     26     10  92.26%  1.845    30.0     48     8   99.07%  1.982    27.8
5      6   94.89%  1.898    29.1     27     8   96.67%  1.933    28.5     49     5   98.53%  1.970    28.0
6      10  97.63%  1.953    28.2     28     3   98.42%  1.968    28.0     50     8   94.38%  1.888    29.3
7      6   97.03%  1.941    28.4     29     7   97.88%  1.958    28.2     51     3   98.49%  1.970    28.0
8      6   97.90%  1.958    28.2     30     4   97.09%  1.942    28.4     52     9   96.16%  1.923    28.7
9      6   96.09%  1.922    28.7     31     4   97.44%  1.949    28.3     53     2   98.02%  1.960    28.1
10     11  98.07%  1.962    28.1     32     9   95.13%  1.903    29.1     54     9   99.38%  1.987    27.7
11     4   89.25%  1.785    31.2     33     5   96.64%  1.933    28.6     55     7   95.72%  1.914    28.8
12     11  97.56%  1.951    28.3     34     6   97.31%  1.946    28.3     56     3   93.68%  1.873    29.5
13     11  96.49%  1.930    28.6     35     10  95.59%  1.912    28.9     57     2   97.77%  1.955    28.2
14     11  96.54%  1.931    28.6     36     7   97.15%  1.943    28.4     58     6   95.41%  1.908    29.0
15     11  97.60%  1.952    28.2     37     5   90.45%  1.809    30.8     59     10  97.87%  1.957    28.2
16     11  97.66%  1.953    28.2     38     2   97.78%  1.956    28.2     60     3   96.70%  1.934    28.5
17     6   95.91%  1.918    28.8     39     10  97.13%  1.942    28.4     61     5   97.53%  1.951    28.3
18     8   94.32%  1.887    29.3     40     6   99.75%  1.995    27.6     62     3   96.03%  1.921    28.7
19     7   98.20%  1.964    28.0     41     3   97.36%  1.947    28.3     63     2   96.58%  1.932    28.6
20     4   95.90%  1.918    28.8     42     8   98.58%  1.972    27.9     64     11  96.53%  1.930    28.6
21     4   97.40%  1.948    28.3     43     8   98.17%  1.963    28.1     88498  2   96.71%  1.934    28.5
22     7   93.85%  1.877    29.5     44     6   99.06%  1.981    27.8
=====  ==  ======  =======  =======  =====  ==  ======  =======  =======  =====  ==  ======  =======  =======

At the default start every seed meets target 1 and 1.7 columns, with 89.25% to 99.75% (median
97.13%) and 1.785 to 1.995 columns. The figure depends on the start as much as on the seed, and
within a seed it changes sharply from one start to the next. ``make perf-starts`` runs each seed at
24 starts spread evenly from its earliest k, its default start, to k = 1,492, which is tREFI/4 +
I/4 cycles of the default timing set, so that the starts of every seed cover a whole round of
per-bank refreshes and one interval more, about 65 cycles apart. It also runs five starts at which
the target was once found missed: seed 11 at k = 88, 85741 at 149, 52 at 71, 24577 at 1,435 and 33
at 1,325. The sweep takes about 6 hours of CPU and runs outside CI:

==============================  ======  ======  =======  ============
Measure, 1,565 runs             Lowest  Median  Highest  Runs below
==============================  ======  ======  =======  ============
DFI data phases busy            88.10%  97.21%  99.96%   none below 85%
Columns per pseudo-channel      1.762   1.944   1.999    none below 1.7
==============================  ======  ======  =======  ============

The lowest run is seed 57 at k = 455. ``make test`` runs seed 1 at its default start and nine
starts at which target 1 was once missed, seed 27 at k = 37, 38 at 36, 51 at 37, 88498 at 24 and
the five above, and ``make regress`` runs nine more (seed 1 at k = 11, 4 at 15, 14 at 18, 34 at 14,
35 at 23, 43 at 19, 45 at 11 and 24, and 53 at 8).

The start moves the traffic against the refresh schedule. A stream's requests for its next page
reach the queues about 35 cycles before it needs the bank, and a REFPB to that bank would hold the
stream for up to tRFCpb and shift it against the other three. Nothing pulls the streams back into
step, so where two streams come to share one bank with different rows, or three one bank group,
tCCD_L and tRCD take the phases until another stall parts them. The refresh target therefore passes
over the bank ahead of each port before the banks that queued requests or pending beats want
(section Refresh). Streams can still meet in one bank from their bases alone.

On the earlier tree the default map missed target 1 on seeds 11 and 51 at its default start. In
both, two ports have bases that agree in byte address bits [14:12] and rows of equal parity, so
these two streams use one bank with different rows at every step. The 26 seeds with such a pair had
a median of 88.06%, against 89.78% for the other 39.

The two folds from the upper row bits and map 9 ran on the same seeds on the earlier tree:

=========================  ======  ======  =======  ===============================
Map and hash               Lowest  Median  Highest  Seeds below 85%
=========================  ======  ======  =======  ===============================
8, ba[1] (default)         84.67%  89.55%  93.64%   11 and 51
8, ba[1], upper ba[0]      83.39%  89.02%  93.75%   45, 55 and 63
8, ba[1], upper bg[0]      74.40%  79.80%  90.56%   28 of 33 (seeds 1 to 32, 88498)
9, ba[1]                   75.86%  86.36%  91.33%   20 of 65
=========================  ======  ======  =======  ===============================

With the upper ba[0] fold, 16 of the 65 seeds have such a pair instead of 26. It meets target 1 on
seeds 1 to 32 and 88498 but misses on three of the seeds 33 to 64, so it moves the misses to other
bases rather than removing them. The upper bg[0] fold gives streams different orders of bank
groups, and two streams in different orders meet in one bank group at some steps whatever their
distance. Map 9 starts 4 KB-aligned streams in all four bank groups rather than two, and was slower
on most seeds.

AXI behaviour
-------------

The four ports are identical AXI4 slaves with 256-bit data and 6-bit IDs. The signals AxCACHE,
AxPROT, AxREGION, AxUSER, WUSER, BUSER and RUSER are not present. Every ready and valid of the block
can be low in any cycle, and every master signal can be held off for any number of cycles. No
transfer is ever dropped.

Bursts and beats
~~~~~~~~~~~~~~~~

Each burst of AxLEN+1 beats is split into beats, and each beat becomes exactly one 32-byte access to
one block. Beat k of a burst with start address A and size S = 2^AxSIZE bytes has the address:

- FIXED: A for every beat.
- INCR: A for beat 0, then (A aligned down to S) + k x S.
- WRAP: as INCR, but wrapping within the window of (AxLEN+1) x S bytes aligned to its own size.
  The start address is aligned down to S first.

Narrow beats (AxSIZE below 5) still access the whole block that holds the beat's address. A read
returns all 32 bytes of that block on RDATA (byte lane j is block byte j), and the master picks its
lanes. A write writes exactly the bytes of the beat's own byte lanes whose WSTRB bit is set. Strobes
outside those lanes, which AXI requires to be low, are ignored. For a full-size beat the mask on the
DFI is therefore the inverse of WSTRB. An INCR burst must not cross a 4 KB boundary (an AXI rule that the block does not
check). Should one do so, the beat address keeps counting. Beats at or above 1 GiB are decode errors:
a read beat returns DECERR with zero data and a write beat writes nothing. The other beats are
served, and B is DECERR. FIXED bursts of any length are accepted.

Each port accepts AW and AR bursts into its own buffers. A read burst is split into up to two beats
per cycle, one for each pseudo-channel, so a 256-byte burst under the default map leaves the
splitter in four cycles. Two consecutive read beats that map to one pseudo-channel leave in
consecutive cycles. A write burst is split into one beat per cycle, the rate at which W delivers
them. WREADY is low until the AW of the burst that the next W beat belongs to has been accepted.
A W beat is never accepted in the cycle of its own burst's AW handshake. W beats follow AW order and
are counted against AWLEN. WLAST is not checked.

Responses
~~~~~~~~~

- B: one response per burst, in AW order per port (whatever the IDs), sent once every beat of the
  burst is in a write queue. A write is visible to reads from then on (see Ordering).
- R: beats of one ID return in AR order. Bursts are not interleaved on R: once the first beat of a
  burst is sent, the next beat sent on that port is its next beat, although RVALID may be low for some
  cycles in between. Bursts of different IDs may return in any order. RLAST marks the last beat.
- A burst may start on R only when every one of its beats holds a return-buffer slot, or when it is the
  port's oldest burst with beats outstanding. This keeps a started burst from waiting on a slot that a
  younger burst of another ID holds. It has no effect on data and only bounds the order of bursts of
  different IDs.
- A port sends one R beat per cycle while RREADY is high and the data of its next beat is in the
  return buffer, also from one burst of an ID to the next.

Each port holds 64 return-buffer slots per pseudo-channel. A read beat takes a slot when it is split
and frees it when it has left on R, so a port has at most 64 read beats in flight per pseudo-channel
and backpressures AR beyond that.

Errors
~~~~~~

===================================  ==============================================
Case                                 Response
===================================  ==============================================
AxSIZE above 5 (more than 32 bytes)  SLVERR for the whole burst
WRAP with AxLEN not 1, 3, 7 or 15    SLVERR for the whole burst
AxADDR bit 31 or 30 set              DECERR for the whole burst
AxBURST = 3 (reserved)               SLVERR for the whole burst
AxLOCK set (exclusive)               Treated as a normal access, OKAY, never EXOKAY
===================================  ==============================================

SLVERR takes precedence over DECERR. The check uses AxADDR, AxSIZE, AxLEN and AxBURST only. An
error read burst returns AxLEN+1 beats with the error response, zero data and RLAST on the last, in
its ID's order. A write burst in error by the table takes all AxLEN+1 W beats, writes nothing, and
returns its B with the error response in AW order. Error beats reach no queue and issue no DRAM
command.

Quality of service and urgency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each pseudo-channel has a read arbiter and a write arbiter, each granting up to two port accesses per
cycle into its queue. A port's access is urgent while ``port_urgent[p]`` is high (sampled when the
beat is split) and high class when AxQOS is at least PORT_QOS.QOS_HIGH. Arbitration is by class:
urgent first, then high class, then the rest. Within a class ports share grants by weighted round
robin with PORT_WEIGHT. Arbitration decides only the order in which beats of different ports enter a
queue, and the exact grant sequence is not part of the interface. Urgency and QoS have no effect on
the schedule of DRAM commands.

Strict classes alone would let a port starve while a higher class keeps a full queue busy, so a
waiting port is promoted by age:

- In every cycle in which an arbiter grants at least one access, each port with an access waiting
  at that arbiter that is not granted counts one lost cycle. The count returns to zero when the port
  is granted or has no access waiting.
- A port with 8 lost cycles is promoted above urgent and high-class ports until it is granted.
  Promoted ports are granted among themselves in round-robin order.
- A port with an access waiting is therefore granted within 11 cycles in which its arbiter grants.

Ordering and visibility
-----------------------

The unit of ordering is the 32-byte block. Two accesses meet only when they address the same block
after the address map, and accesses to different blocks never affect each other's data. The rules
below hold within one reset and concern beats with an OKAY response and the SLVERR beats of
uncorrectable words (see SEC-DED). Other error beats write nothing and read nothing.

For a write beat w we write AW(w), W(w) and B(w) for the cycles of its burst's AW handshake, its own
W handshake and its burst's B handshake. For a read beat r we write AR(r) for the cycle of its burst's
AR handshake and R(r) for the cycle of its own R handshake.

Rules
~~~~~

**Write order.** All write beats to one block take effect in one total order, the block's write order.
The controller fixes it and the testbench does not see it, but it obeys two constraints:

- Two write beats of the same port are ordered as their W handshakes.
- w1 comes before w2 whenever B(w1) < AW(w2), whatever the ports.

Any other pair of writes (different ports, neither ordered by a B) may take either order.

**Byte merge.** The value of a block after a prefix of its write order has, in each byte, the data of
the last write in the prefix whose strobe for that byte is set. A byte that no write in the prefix
sets keeps its value from before the first write, which is zero after reset.

**Read value.** Every read beat r returns the value of its block after some prefix P(r) of the block's
write order, with:

- P(r) contains every write w with B(w) < AR(r). A read whose AR handshake is after the B of a write
  sees that write or a later one.
- P(r) contains no write w with W(w) >= R(r). A read never sees a write whose data arrived after the
  read's data was returned.
- For two reads r1 and r2 of the block with the same port and the same ID, where r1 is earlier in
  AR order (an earlier burst, or an earlier beat of the same burst that falls in the same block, as
  in a FIXED burst or narrow beats), P(r1) is contained in
  P(r2). The second read never returns an older state of the block than the first.

These rules are complete. The reference model must accept every outcome they allow and nothing else.
Reads of different IDs or different ports may observe different prefixes, including a later read
returning an earlier prefix, but every read of a block observes a prefix of the same single write
order. A model can keep, per block, the writes that are not yet ordered against each other and, for
each read, the set of prefixes it allows, and narrow the possible orders as reads return.

Meetings on one block
~~~~~~~~~~~~~~~~~~~~~

=========================================  ===========================================================================
Case                                       Outcome
=========================================  ===========================================================================
Read after write, AR after the write's B   The read sees the write or a later write
Read after write, AR before the write's B  Free: the read may or may not see it
Write after read, W after the read's R     The read does not see the write
Write after read, W before the read's R    Free
Write after write, same port               W handshake order, also across IDs and bursts
Write after write, AW after the other's B  B order, also across ports
Write after write, other cases             Free, but one order for every later read
Accesses arriving in the same cycle        Free, within the rules above (two ports never order each other without a B)
Two reads, same port and ID                The later read sees at least what the earlier saw
Two reads, other cases                     Free, each a prefix of the single write order
Partial write then read                    As any write: merged by byte, read sees a prefix
Partial write, ECC on                      As any write, merged onto every write to the block that precedes it
Write with no strobes                      Takes its place in the write order and changes no byte
Scrub meeting writes to its block          Invisible at the ports, and no write is lost
Read of an uncorrectable word              SLVERR beat, each word as decoded, from a prefix as any read
=========================================  ===========================================================================

How the rules are met
~~~~~~~~~~~~~~~~~~~~~

These points explain the outcomes above and tell the PHY/DRAM model what to expect. They add no
freedom and remove none.

- A write's B is sent only after every beat of its burst is in a write queue, and a read looks up
  the write queue of its pseudo-channel when it enters the read queue. Write beats of one block take
  effect in write-queue order, which is issue order on the DFI.
- If the youngest unissued write to the block writes all 32 bytes, the read is forwarded: it returns
  that write's data from the write buffer and issues no DRAM command. The DRAM model therefore sees
  fewer COL_RD commands than there are read beats.
- If the youngest unissued write to the block is partial, the read waits until that write has been
  issued and then reads the DRAM, so the DRAM merges the bytes.
- A read is not forwarded while an older read of the same block waits unissued in the read queue. It
  waits for the youngest matching write to issue instead. Reads of one block and one port then issue
  in queue order, so two reads of one ID never observe writes going backwards.
- A forwarded read reserves space in a forward buffer of 16 blocks per pseudo-channel until its turn
  in the return stream. The scheduler counts these credits, including forwards in flight, and issues
  no forwarded read without one, at any programmed RL.
- A write-buffer slot is reused only after its data has gone to the DFI and every read forwarded from
  it has taken its data.

Ordering with ECC on
~~~~~~~~~~~~~~~~~~~~

With ECC on the rules above hold unchanged at the ports. A write with no strobes keeps its place in
the block's write order and changes no byte, and a scrub is invisible at the ports. A read beat that
meets an uncorrectable error returns SLVERR with each word as SEC-DED gives it, and which writes its
words hold follows the rules above. The points below say how the queues keep the rules when partial writes are merged by
read-modify-write (RMW) and when the scrub engine writes the DRAM. The RMW buffer has 8 entries per
pseudo-channel.

- A partial write (a mask that is not all ones, but not empty) and every scrub write take an RMW
  buffer entry when they enter the write queue, and each owes one RMW read. A write with no strobes
  takes none and owes none. A partial write waits at its port, and a due scrub waits in the scrub
  engine, until an entry is free. The entry is freed when the write's data has gone to the DFI, or
  when the write completes without a DRAM access.
- The RMW read enters the read queue in its write's insert cycle or in the next cycle on the first
  read insert lane, always ahead of every host read inserted later. Every read that can wait on the
  write is therefore younger than its RMW read.
- The read queue holds at most 64 - 8 = 56 host reads, so an RMW read always finds a free entry and
  never stalls.
- A due scrub enters through the write arbiter of its pseudo-channel, in a cycle in which fewer than
  two port writes are granted and a write-queue entry and an RMW buffer entry are free. Port
  writes come first, so a partial port write waiting for an RMW buffer entry takes a freed one
  ahead of the scrub. A scrub that has waited through 8 cycles with port grants takes the place of
  one port grant and the first free RMW buffer entry, and a partial port write is granted beside it
  only when a second entry is free. Writes on every port, partial or full, therefore cannot hold a
  due scrub off once it has waited through those 8 cycles and a write-queue entry and an RMW buffer
  entry are free.
- The RMW read of write W sees exactly the writes to the block that are older than W. Its RAW
  lookup takes the youngest unissued write to the block that is older than W, including the write on
  insert lane 0 of W's own cycle when W is on lane 1. It never matches W or a younger write. In the
  next cycle W and the lane 1 write of W's cycle are already queued, so the lookup then stops at
  W's own entry. A full-mask match forwards that write's data into the RMW buffer entry, with the
  write-buffer slot's pending-forward count raised as for a host forward. Any other match makes the
  RMW read wait until that write issues or completes. No match sends it to the DRAM.
- A write whose block has an older unissued write (the lane 0 write of its own cycle included)
  records the youngest one as its WAW wait and is not issuable until that write issues or completes.
  Writes to one block therefore reach the DRAM in queue order even when an older write still waits
  for its old data.
- The tag broadcast of a write issued in cycle t releases the RAW and WAW waits on it at the end of
  t, and is also compared with the match of every RMW read and every write inserted in t, so neither
  waits for a write that has already gone.
- A full-mask write is issuable with its WAW wait clear. A partial write also needs its old data in
  the RMW buffer. It merges its new bytes with the old data and writes the whole block, and a word
  read with an uncorrectable error that its mask does not fully cover is written poisoned (see
  SEC-DED).
- A scrub write, once its old data is in, decides on the data as decoded (forwarded data count as
  clean). With a correctable error in any word it is issuable and writes the corrected block back,
  poisoning any word that was uncorrectable. Otherwise it completes without a DRAM access, clean or
  with an uncorrectable error left in place for software to see.
- A write with no strobes, and a scrub that completes, complete only once their WAW wait is clear.
  A completion releases every RAW and WAW wait on the write, as an issue does. It takes no data-bus
  slot and needs no write batch, so it can take place in a batch of either direction. A write batch
  could not be relied on, because no issuable write may be queued to start one.
- A host read looks up the write queue as with ECC off. It forwards only from a youngest match that
  had a full mask when it entered the queue, and waits for any other youngest match (partial, no
  strobes or scrub) to issue or complete. Forwarded data skips the decoder. An older unissued read
  of the block that stops a forward may be a host read or an RMW read.

A host read thus sees every write that entered the write queue before it, merged by byte, whether
that write is issued or waits for its old data. An RMW read and a scrub see the writes older than
their own write and none younger, because every younger write to the block waits for them. A scrub
never writes stale data back, and a word read with an uncorrectable error is never written back
with check bits that decode clean.

Ordering models
~~~~~~~~~~~~~~~

The rules above were model-checked in Murphi before the RTL was written, as the document Ordering
models describes. A message model follows two ports, both pseudo-channels and the read return one
step at a time, and a pipeline model follows the insert, issue and return of one pseudo-channel
cycle by cycle. Each fix below is part of this specification, and the model finds the failing case
again when the fix is taken out:

=============================================  ===========================================  ==============================
Failing case without the fix                   Fix                                          Test
=============================================  ===========================================  ==============================
A read forwarded past an older read of its     No forward while an older unissued read of   ``same_id_read_monotonic``,
block returns newer data than that read        the block is queued                          ``raw_full_behind_older_read``
Two reads of one ID and block issue out of     Reads of one port to one block issue oldest  ``same_id_read_monotonic``
order around a partial write                   first
A started burst waits on a slot that a         Burst start rule (Responses)                 ``rr_partition_full``
younger burst of another ID holds (deadlock)
A read forwarded from a partial write returns  A read whose youngest match is partial       ``raw_partial_order``
a stale byte                                   waits for that write
A write-buffer slot is reused while a forward  Slot reuse rule above                        ``fwd_slot_reuse``
from it is pending
A read inserted in the cycle its partial       The tag broadcast of a cycle also releases   ``raw_partial_order``
write issues waits forever (deadlock)          the read inserted in it
=============================================  ===========================================  ==============================

The models are small. The message model has two ports with two IDs each, two blocks, queues of
three entries and bursts of at most two beats. The pipeline model has one port, two blocks, two
entries per queue and one insert lane. A run of either takes at most three reads and two writes,
never both at once. Watermarks, the page policy, refresh, error responses, the second insert lane
and the second column pick are left out of both, and are covered by the top-level tests.

The rules with ECC on were checked by two more models before the RMW RTL was written. The RMW
message model follows one bank with ECC on: partial writes, writes with no strobes and scrub
writes, their RMW reads, the RMW buffer and the read-queue reservation, bit errors, batching with
the RMW trigger, and the bypass limit, which it lets reach any queued entry at any time. A run may
add an endless stream of eligible reads to another bank. The RMW pipeline model follows the write
queue cycle by cycle, with two write insert lanes, RMW reads entering in their write's cycle or the
next, and writes issued in the cycle of those lookups. Each fix below is part of this
specification, and the model finds the failing case again when the fix is taken out. The tests were
written before the RMW RTL.

=============================================  ===========================================  ==============================
Failing case without the fix                   Fix                                          Test
=============================================  ===========================================  ==============================
A clean scrub or a no-strobe write completes   Completion waits for the write's own WAW     ``ecc_scrub_behind_full_write``,
while an older write to its block is queued,   wait                                         ``ecc_no_strobe_between``
and a read waiting on it returns older data
A full write issues before an older partial    Explicit WAW wait, set at insert             ``ecc_waw_partial_full``
write that waits for its old data
An RMW read matches its own write, which       RMW lookup matches only older writes         ``ecc_partial_same_block``
waits for it (deadlock)
An uncovered word read uncorrectable is        Poisoned check bits (see SEC-DED)            ``ecc_poison_word``
written with clean check bits
A scrub that completes without a write and     A completion needs no write batch            ``ecc_scrub_ue_read_waits``
that reads wait on waits for a write batch
that no issuable write starts (deadlock)
A RAW batch starts for a write whose RMW read  A write batch starts and runs only while a   ``ecc_raw_batch_unissuable``
needs a read batch (deadlock)                  write is issuable
A RAW batch waits for the awaited write, held  The RAW trigger takes any issuable write     ``ecc_raw_waw_chain``
by an older issuable write to its block,
under a read stream (deadlock)
Issuable partial writes hold every RMW entry   RMW trigger                                  ``ecc_rmw_entries_held``
under a read stream (deadlock)
A due scrub waits for an RMW entry that        The RMW trigger counts a due scrub           ``ecc_scrub_rmw_starved``
issuable writes hold (deadlock)
A bypass-limited host read waits on a write    The RMW read enters ahead of later host      ``ecc_bypass_limit_partial``
whose RMW read is younger (deadlock)           reads
Host reads fill the read queue and wait on a   Read-queue reservation                       ``ecc_rmw_read_queue_full``
write whose RMW read cannot enter (deadlock)
The RMW read of a lane 1 write misses the      Lookup includes the lane 0 write of the      ``ecc_partial_same_block``
lane 0 write of its cycle and merges over it   cycle
A lane 1 write overtakes the lane 0 write to   WAW lookup includes the lane 0 write         ``ecc_waw_partial_full``
its block of its cycle
An RMW read or a write inserted in the cycle   The tag broadcast of a cycle also releases   ``ecc_rmw_write_issue_same_cycle``
its match issues waits forever (deadlock)      the RMW read and WAW wait inserted in it
An RMW read a cycle late matches its own or a  The late lookup stops at the write's own     ``ecc_partial_same_block``
younger write (deadlock)                       entry
=============================================  ===========================================  ==============================

The RMW message model has one bank, blocks of two words, queues of three entries and one or two RMW
buffer entries, and takes at most three reads, three writes, two scrubs and two bit errors per run,
never all at once. The
RMW pipeline model leaves out host reads, batching and errors, and takes at most four writes. Both
leave out refresh, self-refresh, bank timing and the code itself, which the top-level tests cover.
The read-queue reservation is not needed to avoid the deadlock above once the RMW read enters ahead
of later host reads, but it is kept so that an RMW read never stalls, and the models check that it
never finds the queue full.

Page policy
-----------

The page policy follows the mechanism of "Adaptive DRAM Page Policy to Optimize for Temporal Access
Locality" (section Description). A page is kept open after a column only while the queues hold
another request for it, and it is closed conventionally otherwise. Its effect at the ports is the
``dfi_col_ap`` bit, the PRE commands and the counters. The rules below use the queue contents, which
the testbench cannot see, so they are checked at the top level through the targets, the counters and
the bound checkers. Forwarded reads issue no DRAM command and take no part in the page policy.

Hits and page match
~~~~~~~~~~~~~~~~~~~

Every queued request of a pseudo-channel, read or write, has a hit bit that is set while its bank is
open to its row. The bit is learned when the request enters its queue and is kept current by
broadcasts to both queues of the pseudo-channel:

- ACT(b, row) sets the hit bit of every request to (b, row) and clears it for every other row of b.
- PRE(b), a column with auto-precharge to b, and REFPB(b) clear every hit bit of bank b.
- PREA and REFAB clear every hit bit of the pseudo-channel.

A queued request whose hit bit is set is a queued hit on its bank, with one exception. A write that
may complete without a DRAM access keeps its hit bit but is not a queued hit. With ECC on these are
a write with no strobes, and a scrub write until its old data show a correctable error (see Ordering
with ECC on). Such a write therefore keeps no page open, and every queued hit leaves its queue by a
column. A scrub write whose old data show a correctable error is a queued hit from then on, and its
write-back may need an ACT of its own.

Bank b has a page match when more than one queued hit, counting both queues, is on b.

Bank b has a pending match when a pending beat of the pseudo-channel, read or write, is to the row
that b has open. A beat is pending while its port holds it between the handshake (AR for a read, W
for a write) and its queue, in the port stages that section Bursts and beats names as pending. A
pending match makes no request issuable and counts no bypass. The beat learns its hit bit when it
enters its queue, like every request.

A beat counts once. The flags that choose the auto-precharge bit of a column in cycle t are formed in
cycle t-1. A beat that enters its queue in cycle t therefore counts as pending for the columns chosen
up to cycle t and as a queued request for those chosen from cycle t+2. The columns chosen in cycle
t+1, the first cycle in which the beat can be chosen itself, count it as neither, so that the last
beat of a run never keeps its own page open. Likewise a request chosen in cycle t no longer counts
for the columns chosen in cycle t+1.

Auto-precharge
~~~~~~~~~~~~~~

The auto-precharge bit of a column is decided when the column is chosen, from the page-match flags
of that cycle, so the bank state knows at once whether the bank is closing. POLICY.MODE selects:

============  ==================================================================================
Mode          Auto-precharge of a column to bank b
============  ==================================================================================
closed (0)    Always set.
adaptive (1)  Clear when b has a page match, or a pending match while POLICY.HOLD is not 0, and b
              is neither bypass-limited, nor near-limit blocked, nor refresh-urgent, and the column
              is not a direction-switch close. Otherwise set.
open (2)      Never set. Pages close only by PRE.
============  ==================================================================================

Closed and open mode ignore pending beats. In adaptive mode a page stays open until the last hit
that the controller holds for it has issued, or until the bank becomes bypass-limited, whichever
comes first. A page kept open by a pending match alone is held for at most POLICY.HOLD cycles (see
Hold limit). The near-limit block is defined under Bypass limit.

Hold limit
~~~~~~~~~~

A column chosen in cycle c without auto-precharge, in adaptive mode with POLICY.HOLD not 0, holds
its bank b. The hold ends when one of these happens first:

- either queue holds a queued hit on b,
- b closes (PRE, PREA, auto-precharge, or refresh),
- another column to b is chosen, which starts a new hold if it has no auto-precharge either.

Otherwise the hold runs out in cycle c + 1 + POLICY.HOLD. It also runs out at once when b becomes
bypass-limited or refresh-urgent during the hold, when POLICY.MODE leaves adaptive mode, and when
POLICY.HOLD is lowered to or below the cycles that the hold has lasted. From the cycle in which it
runs out, the row command of the pseudo-channel closes b by PRE as soon as tRTP or tWR allow. That
PRE ranks below refresh work and the closes for power-down and self-refresh, and above every ACT.
Each such PRE is counted in CNT_HOLD_PRE.

While b is held and its hold has not run out, the PRE of a waiting request (the first rule under
Precharge) does not close b. A pending beat that never enters its queue, because its queue is
full, its arbiter is busy or its return slot is not free, therefore costs at most POLICY.HOLD
cycles and a PRE. A page opened in adaptive mode never stays open without a queued hit for longer, and a
beat that waits for a queue entry keeps a page from the queued requests for at most that long, so a
full queue cannot deadlock.

Refresh, power-down and self-refresh close a held bank like any other open bank, and their
closing commands end the hold. Reset ends every hold. Because a queued hit ends the hold, only a
pending match alone keeps a page open this way.

Precharge
~~~~~~~~~

A PRE to an open bank b is chosen in open and adaptive mode when one of these holds. The first rule
applies in every mode.

- A queued request of the current batch direction wants another row of b, no issuable hit of that
  direction to b remains, and b is not held (see Hold limit). Hits that the other queue holds do not
  keep the page open then.
- The hold of b has run out (see Hold limit).
- Bank b is bypass-limited or refresh-urgent and its oldest request wants another row.
- Refresh wants bank b (see Refresh), or every bank must close for power-down or self-refresh, in
  which case PREA is used when its timing allows.

A bank with an owed mitigation is closed by PRE in every mode, closed mode included (see
Row-hammer protection). Pages that open mode left open stay open after a change of MODE until a
request to another row, refresh or power-down closes them.

Direction switch
~~~~~~~~~~~~~~~~

In adaptive mode the column commands chosen in the last cycle of a batch (at most two) carry
auto-precharge unless the queue of the incoming direction holds a queued hit on their page, or,
while POLICY.HOLD is not 0, a pending beat of the incoming direction is to their page. Fewer stale
pages are then left for the other direction, as the reference document describes for the last two
transactions (section Description). A read and a write to one page split across the two queues at a
switch are served as hits, without closing and reopening the page.

Bypass limit
~~~~~~~~~~~~

A column that issues as a hit to bank b bypasses every older request in the same queue that waits
for another row of b. Each request counts its own bypasses. When any request of bank b has been
bypassed POLICY.BYPASS_LIMIT times (default 8), bank b becomes bypass-limited:

- no hit to b younger than that request may issue,
- the next column to b carries auto-precharge (in open mode a PRE closes b instead),
- the requests of bank b in that queue are served oldest first,

until that request leaves the queue. No request is therefore bypassed more than BYPASS_LIMIT times.
We keep the count per request rather than one counter per queue because a shared counter reset when
the oldest request leaves cannot bound the count of the next-oldest request. This is the starvation
guard of the reference document (section "Prevention of starvation"). Each bypassing column and each
bank that becomes bypass-limited is counted (CNT_BYPASS, CNT_DISABLE).

A bank whose refresh is urgent is treated the same way as a bypass-limited bank, so a run of hits
cannot hold a page open past the refresh limit. In open mode no column to it issues until it has
been closed, because hits that issue in every cycle would leave no gap for its PRE. Refresh of a
bank clears the hits of that bank.

A column's bypasses are counted when it issues, in the cycle after it is chosen, so the column
chosen in cycle t does not yet see the bypasses of the column chosen in cycle t-1. To keep the bound
exact, bank b is near-limit blocked in cycle t when the column to b chosen in cycle t-1, in the
direction being chosen, is younger than a request of bank b in its queue that holds no hit and whose
count in cycle t-1 is one of these:

- BYPASS_LIMIT-1,
- BYPASS_LIMIT-2, when a column to b was also chosen in cycle t-2.

While b is near-limit blocked, no hit to b younger than a waiting request of b at BYPASS_LIMIT-1 is
chosen, and a column to b that is chosen carries auto-precharge. A column to b that passes no such
request leaves the next cycle free, so hits can follow each other in consecutive cycles up to the
limit, at every limit.

Each column is held to the BYPASS_LIMIT in force in the cycle it is chosen, and never bypasses a
request whose count has reached that limit. A write of POLICY is in force from the cycle after its
access phase, and the columns chosen from that cycle on are held to the new limit. In the first
cycle of a new limit, every bank with a column of the previous cycle is near-limit blocked, because
that column was checked against the old limit. A lowered limit at or below the count of a request
makes its bank bypass-limited, and that request is not bypassed again but keeps its count. A raised
limit releases a bypass-limited bank as soon as it is in force, when every count of the bank is
below the new limit, and its requests can then be bypassed up to the new limit. A column reaches
the DFI after the command delay (see Scheduling), so at the DFI a column is held to the limit in
force that many cycles before its command.

A read beat enters its queue at least 3 and at most 8 cycles after its AR handshake, and a write
beat at least 4 and at most 8 cycles after its W handshake, when no older beat of its port waits,
its queue has a free entry and its arbiter is not held. The lower figures are the unloaded front
ends of section Read path budget (the CAM write is at the end of cycle 3 for a read whose handshake
is in cycle 0), and the upper figures leave room for arbitration against other ports. A top-level
test uses this to tell older from younger requests at the ports.

Scheduling
----------

Each pseudo-channel has its own scheduler. Per cycle it chooses at most one row command (ACT, PRE,
PREA, REFPB, REFAB or RFM) and at most two column commands, each placed at the first phase of its slot that
meets every timing rule. The two columns of one cycle go to different bank groups, and two reads in
one cycle (DRAM or forwarded) belong to different ports. Among the requests that can issue, the oldest
goes first. A bank that the row command of a cycle addresses takes no column in that cycle.

A command chosen in cycle t is driven on the DFI in cycle t+D. We call D the command delay. It is
set by the smaller of WL and RL: D is 2 when both are at least 8 CK (the default timing set has WL 8
and RL 24), 3 when the smaller is 4 to 7 CK and 4 when it is 2 or 3 CK. The write data of a column
must reach the DFI WL CK after it, and the read return must know of a read before its data can
arrive RL CK after it. Row commands, read and write columns and write data always take the same D.

The row command is the first of these, in priority order, that can issue in the cycle:

1. Refresh work of an urgent refresh (the PRE or PREA that it needs, then REFPB or REFAB).
2. Mitigation work (see Row-hammer protection): a PRE of the bank whose RFM is requested while that
   bank is open, then the RFM once it is Idle.
3. Refresh work of a refresh that is due but not urgent.
4. The closes for power-down and self-refresh.
5. A PRE for a bank whose hold has run out.
6. An ACT for the oldest request whose bank is idle.
7. A PRE by the other rules of the page policy.

tRRD_S, tRRD_L and tFAW apply per pseudo-channel. With RH_CTRL.EN clear there is no mitigation work
and the order is that of release 1.1.

Batching
~~~~~~~~

The DRAM columns of a pseudo-channel come in batches of one direction. Reads are the default. A
forwarded read may issue in a batch of either direction. In what follows a read is eligible when it
is queued, not yet issued and not waiting on a write (RAW wait). The number of reads issued since the
current read batch began, forwarded reads included, is the read count.

A write batch may start only when the read count has reached BATCH.MIN_READ_BATCH or no read is
eligible. We call this the read guard. With the guard met, a write batch starts when one of these
triggers holds, checked in this order:

============  =========================================================  =============================
Trigger       Starts when                                                Ends when
============  =========================================================  =============================
watermark     the write queue holds at least WATERMARK.WQ_HIGH entries   it holds WQ_LOW or fewer
RAW           a queued read waits on a write                             no queued read waits on a
                                                                         write
idle          no read is eligible and a write is queued                  a read is eligible
============  =========================================================  =============================

Every write batch also ends when the write queue is empty, or when it has issued
BATCH.MAX_WRITE_BATCH writes and a read is queued. After a write batch the read count restarts at
zero, so the read direction stays until the minimum number of reads has issued or every queued read
waits on a write, whatever trigger would start the next write batch. The maximum write batch thus
guarantees reads a turn. The read guard also holds for the first read batch after reset.

The turnaround between batches follows tRTW (read to write) and tWTR_S or tWTR_L (write to read)
from the DRAM rules.

With ECC on a queued write may wait for its old data or for an older write to its block (see
Ordering with ECC on). We call a write issuable when it waits for neither. Batching then follows
these rules, in addition to those above:

- The write queue level counts every queued write, issuable or not.
- A write batch of any trigger starts only when a write is issuable, and ends when none is.
- The RAW trigger holds when a queued read, host or RMW, waits on a write and any write is
  issuable. The awaited write itself need not be issuable, because it may wait for an older write
  to its block that is. The RAW batch ends when no queued read waits on a write.
- A fourth trigger, RMW, is checked after the idle trigger. It holds when a partial write waits at a
  port for an RMW buffer entry, or a due scrub waits for one, and a write is issuable. The RMW
  batch ends when nothing waits for an entry.
- A write that completes without a DRAM access (no strobes, or a scrub that writes nothing back)
  needs no batch. Completions and forwarded reads go in batches of either direction.

Without the RMW trigger, issuable partial writes that hold every RMW buffer entry below the high
watermark would never be issued under an endless stream of eligible reads, and the next partial
write, with every read that waits on it, would wait forever. With ECC off a write waits only for an
older write to its block, so the oldest queued write is always issuable and these rules give the
batches of release 1.0.

Forward buffer
~~~~~~~~~~~~~~

Forwarded data waits in a forward buffer of 16 blocks per pseudo-channel until its turn in the
return stream, behind reads issued earlier to the DRAM. The scheduler keeps a credit count for it,
including forwards in flight, and issues no forwarded read without a credit. A read queue full of
forwards therefore never overruns the buffer, at any programmed RL.

Refresh
-------

Refresh is scheduled per pseudo-channel. REFRESH.ALL_BANK selects the mode.

- Per-bank mode (default). The pseudo-channel owes one REFPB every I = tREFI/16 CK. REFPBs come
  in rounds of 16, in which every bank is refreshed exactly once, in any order. The controller steers
  to banks with no queued hits, and first to banks that no request wants and no read stream is
  about to enter. A new round starts at every T0 (below), and refreshes issued before it do not
  count toward it.
- All-bank mode. The pseudo-channel owes one REFAB every tREFI CK. Both pseudo-channels refresh in
  the same cycle (PC0 at phase 0 and PC1 at phase 2), so one pseudo-channel does not stall ports that
  the other could serve.

After initialization the controller issues only REFPB in per-bank mode and only REFAB in all-bank
mode. Refresh commands of the init table do not count toward the schedule.

The refresh debt of a pseudo-channel is the number of intervals elapsed since the schedule started
minus the number of refreshes issued since then. The schedule starts with zero debt at T0, which is:

- after initialization, the CK of the last init command on the DFI plus the WAIT_CK of its table entry
  and of every NOP or empty-mask entry up to the LAST entry,
- after self-refresh, the CK of SRX plus tXS.

The first interval ends at T0 + I (T0 + tREFI in all-bank mode). The controller starts its own count
no later than T0 and less than one interval before it, so its debt is the model's debt or one more.

Refresh is due while the debt is positive. The urgent level is POSTPONE_LIMIT - 1, but at least 1 (7
by default). Below it a due refresh is postponed while the banks still owed in the round hold queued
hits (in all-bank mode, while any request is queued in either pseudo-channel). At the urgent level
the target bank (every bank in all-bank mode) is treated as bypass-limited, no new ACT goes to it,
and PRE and the refresh follow as soon as tRTP, tWR and tRP allow. While both queues of the
pseudo-channel are empty, refresh is pulled in ahead of time until the debt reaches
-REFRESH.PULLIN_LIMIT. A refresh of a bank clears that bank's hits.

In per-bank mode the target is a bank still owed in the round. We call a bank busy while it is
Refreshing after a REFPB or RFM, or owes a mitigation (see Row-hammer protection). A request wants
bank b while it is queued for b and still needs its column there (a forwarded read or a write that
may complete without a DRAM access does not), or while it is a pending beat to b (see Page policy),
whatever its row.

Each AXI port also names the bank that its read stream enters next. The page span of the map is 2^s
blocks, where s is the number of low block-address bits, from a[0] up, that the map gives to pc and
column (s = 6 with the default map, a span of 2 KB). For each accepted read burst, with block
address a, the port decodes a + 2^s (modulo 2^25, so the last span of the 1 GiB wraps to the first)
through the address map, hash included. A stream of consecutive addresses leaves its page for that
bank. The bank is ahead of the port in the pseudo-channel of the decoded address, or in both
pseudo-channels when the pc select is below s. A port names one bank at a time. A burst with a
decode error leaves it naming none, and a burst that gets SLVERR names its bank like any other. For
a handshake in cycle t the refresh target chosen in cycle t + 3 and later sees the new bank, and
until then the bank of the port's previous burst. A cycle in which the port holds no read beat,
neither to split nor to return, clears the bank for the targets chosen from two cycles later. Write
bursts name no bank.

The target is taken from the first of these groups that holds a bank of the round:

1. banks that are not busy, have no queued hits, are wanted by no request and are ahead of no port,
2. banks that are not busy, have no queued hits and are wanted by no request,
3. banks that are not busy and have no queued hits,
4. for an urgent refresh, banks that are not busy, and below the urgent level, banks without queued
   hits,
5. the other group of item 4,
6. every bank of the round.

Groups 1 and 2 keep a refresh off a bank that a queued miss or a beat on its way to the queue is
about to open, where the REFPB would hold the request for tRFCpb. Group 1 also keeps it off the bank
that a stream enters next, whose first request reaches the queue only when the port's earlier bursts
have left room for it. With the default timing set and a port that keeps four bursts outstanding,
that is about 35 cycles before the stream needs the bank, while tRFCpb is 57.5 cycles. A refresh
that holds a stream shifts it against the other streams, and two streams that come to share one bank
with different rows then stay in step and slow each other down (section Choice of the default map).

A due refresh thus waits for a busy bank rather than close a bank with hits, and an urgent refresh
does the reverse. An urgent target stays the target until its REFPB issues.

The controller places a refresh of a bank no earlier than tRC after that bank's last ACT, as it
would an ACT. This is stricter than the DRAM rules above and can only be seen when tRC exceeds
tRAS + tRP, so the DRAM model does not check it.

The DRAM model checks, at every CK from T0 on, that the debt is at most POSTPONE_LIMIT and at least
-PULLIN_LIMIT - 1, that each round refreshes every bank once, and in all-bank mode that the two
pseudo-channels refresh in the same cycle. No refresh is issued and the debt is not counted between
SRE and the restart after SRX. The refresh fields are meant to be written before INIT_START or
while SR_ACTIVE is set. A write at any other time is accepted, but its effect on the schedule is not
specified and no test does it.

The debt bound needs room for an urgent refresh within one interval, with the protection on or
off. From the cycle in which it turns urgent, the refresh waits for an ACT to its bank chosen just
before, for the one column to that bank that may still issue (with auto-precharge), for the close,
and for the activate limits that REFPB and REFAB count in. With one tCCD_L before that column this
takes at most::

   H0 = max(tRC, tRAS + tRP, tRCD + tCCD_L + max(tRTP, WL + 2 + tWR) + tRP)
   + max(tRRD_S, tRRD_L) + tFAW + 16 CK.

The debt bound is only specified for timing sets with H0 at most I. Sets with a larger H0 are
unsupported, for example tREFI 1024 (I = 64 CK) with tFAW 255 and tRRD_L 254. The
default set has H0 = 124 CK against I = 351 CK.

With RH_CTRL.EN set, an RFM chosen just before a refresh turns urgent can keep the target bank
Refreshing for tRFM, and the refresh then also waits for tFAW. An urgent refresh has one interval
before the debt passes the limit when POSTPONE_LIMIT is 1, and two intervals otherwise. The debt
bound is therefore only specified, and only tested, when tRFM + tFAW + 16 CK fits in that time (I or
2 x I, I = tREFI/16 in per-bank mode and tREFI in all-bank mode). The default set needs 270 CK
and has 702 CK.

No RFM is chosen while the debt is at POSTPONE_LIMIT, nor in all-bank mode while a REFAB is urgent.
The bound then holds for every timing set that meets the condition, for these reasons:

- A refresh that issues after the debt reached the limit leaves the debt at the urgent level. The
  next target is urgent at once and has one interval less than the first.
- Once chosen, an urgent target gets no RFM before its refresh, because the refresh goes first in a
  cycle where both could issue.
- An RFM that still holds the next target was therefore chosen before the debt last rose to the
  urgent level or to the limit, two intervals before the refresh is due (one interval when
  POSTPONE_LIMIT is 1). The refresh waits at most tRFM + tFAW + 16 CK from that point, which the
  condition covers.
- The other waits of an urgent refresh are the same as with the protection off, where they must fit
  in one interval for the bound to hold at all. They are the close of its bank (tRAS after its ACT,
  and tRTP or tWR after a column that issues before the PRE), tRP, tRC, tRRD and tFAW.

In the default set an urgent refresh never waits a whole interval (section Read latency bound), so
the debt never reaches the limit there and no RFM is held.

Initialization
--------------

The init table has 16 entries of two words (INIT registers). Each entry names a command (ROW_NOP,
ROW_PREA, ROW_REFAB or ROW_MRS), the pseudo-channels it goes to (PC_MASK bit c for PCc), for MRS the
mode register number and the opcode, a wait in CK, and a LAST flag. The default table, which is legal
for the default timing set, is:

=====  =========  ==========  ======  =====  =========  ====
Entry  Command    PC_MASK     BANK    ADDR   WAIT_CK    LAST
=====  =========  ==========  ======  =====  =========  ====
0      NOP        3           0       0      16         0
1      PREA       3           0       0      20         0
2      MRS        3           0       0      12         0
3      MRS        3           1       0      12         0
4      MRS        3           2       0      12         0
5      MRS        3           3       0      12         0
6      REFAB      3           0       0      504        0
7      REFAB      3           0       0      504        1
8-15   NOP        0           0       0      0          0
=====  =========  ==========  ======  =====  =========  ====

Bit 0 of ADDR in entry 5, the MRS to MR3, is the device's ECC mode (see SEC-DED) and follows
ECC_CTRL.EN until initialization starts. It resets to ``ecc_enable`` and takes the EN value of every
accepted ECC_CTRL write before INIT_STARTED, so entry 5 word 0 reads 0x10336 when EN is set. A write
of INIT[5] word 0 sets the bit as written. With ``ecc_enable`` low and EN never written, the table
is the one above.

The sequence after a start (CTRL.INIT_START or ``init_auto_start``) is:

1. STATUS.INIT_STARTED is set, and the timing, address-map and init registers lock.
2. ``dfi_reset_n`` and ``dfi_init_start`` rise. ``dfi_init_start`` falls after
   ``dfi_init_complete`` is seen high.
3. ``dfi_cke`` rises, and the controller waits tXS.
4. The table runs from entry 0. An entry places its command for every pseudo-channel in PC_MASK in one
   cycle (PC0 at phase 0, PC1 at phase 2), and the next entry follows at least WAIT_CK CK later. A
   NOP entry places nothing and only waits, and so does an entry with an empty PC_MASK. The table
   stops after the entry with LAST set, or after entry 15.
5. After the last wait, STATUS.INIT_DONE is set, refresh starts with zero debt and the AXI ports open.

The controller does not check the table against the timing registers. A table that breaks a DRAM rule
is flagged by the DRAM model.

Power-down
~~~~~~~~~~

With POWER.PD_ENABLE set, the channel enters power-down after POWER.PD_IDLE consecutive idle
cycles. A cycle is idle when both pseudo-channels have empty queues and nothing in flight and no port
holds a valid AXI request or a burst in progress. Idle cycles are counted whether or not PD_ENABLE
is set, so setting PD_ENABLE on a channel that has been idle for PD_IDLE cycles starts the entry at
once. Refresh commands do not count as activity, but
entry waits until a refresh in progress has finished. Once the idle count is reached, refresh is no
longer pulled in. Entry holds the schedulers, closes every open page
(PREA or PRE), waits until every bank is idle, then places PDE with ``dfi_cke`` low. STATUS.PD_ACTIVE
is set from the PDE cycle to the PDX cycle.

Power-down exits on port activity, queued work, or refresh reaching the urgent level (refresh is
postponed while powered down). Exit places PDX with ``dfi_cke`` high, no earlier than tCKE after PDE,
and commands resume after tXP. An access that arrives in power-down waits for the exit.

Self-refresh
~~~~~~~~~~~~

Setting CTRL.SR_REQ requests self-refresh, and the request takes effect in bounded time even under
traffic:

1. The arbiters stop granting at once. The ports keep accepting AXI handshakes into their own buffers
   and then backpressure.
2. The queued work of both pseudo-channels drains, including read data still due from the DRAM.
3. Every page closes, and the controller waits until every bank is idle.
4. SRE is placed with ``dfi_cke`` low, and STATUS.SR_ACTIVE is set.

With the default registers SRE follows the SR_REQ write within 4,200 cycles with RH_CTRL.EN clear,
and within 19,200 cycles with it set (see Read latency bound).
An SR_REQ set before INIT_DONE takes effect after INIT_DONE. Once the request has been seen the entry
completes even if SR_REQ is cleared meanwhile. Clearing SR_REQ after that places SRX with
``dfi_cke`` high (no earlier than tCKE after SRE), clears SR_ACTIVE, waits tXS, restarts refresh with
zero debt, and resumes grants. Power-down is not entered while SR_REQ is set.

SEC-DED
-------

With ECC_CTRL.EN set, the controller protects each 64-bit word of a block with 8 check bits of a
(72,64) single-error-correcting, double-error-detecting Hsiao code. Check bits are computed on every
write and sent on the mask lanes (see Check-bit lanes). Every DRAM read is decoded before its data
reaches the return buffer: a single-bit error in a word is corrected and a double-bit error is
flagged. ECC is off unless ``ecc_enable`` is high or software sets EN, and with it off the AXI ports
and the DFI behave exactly as they do without ECC.

Code
~~~~

Data bit j of word w is bit 64w+j of the block (bit j mod 8 of block byte 8w + j div 8). Check bit
i is the XOR of the data bits j for which bit j of row i below is set:

===  ======================
Row  Mask of data bits
===  ======================
0    ``0xf1000000001fffff``
1    ``0xe300000fffe0003f``
2    ``0xc7003ff003e007c1``
3    ``0x8f0fc0f03c207842``
4    ``0x1f71c711c4438884``
5    ``0x3eb65926488c9108``
6    ``0x7cdaaa4a91152210``
7    ``0xf8ed348d221a4420``
===  ======================

Read by column, the matrix gives data bits 0 to 55 the 56 check-bit sets of three bits, in
lexicographic order ({0,1,2}, {0,1,3}, ... {5,6,7}), and data bits 56 to 63 the sets of five
adjacent check bits {k, ..., k+4 mod 8} for k = 0 to 7. Check bit i has its own column {i}. Every
column is distinct and of odd weight, and every check bit covers 26 data bits. A word of all zeros
has check bits of zero.

The syndrome of a read word is its check bits XOR the check bits computed from its data. The
decoder classifies each word:

==================================================  ====================================================
Syndrome                                            Result
==================================================  ====================================================
Zero                                                Clean
Equal to the column of data bit j                   Corrected error (CE), data bit j inverted
One bit set (the column of a check bit)             Corrected error (CE), data unchanged
Any other value (even weight, or an unused column)  Uncorrectable error (UE), data as read
==================================================  ====================================================

Every single-bit error is therefore corrected and every double-bit error is a UE. Errors of three or
more bits may be reported as a CE with wrong data, or not at all.

Device ECC mode
~~~~~~~~~~~~~~~

The device stores the check bits beside the data when bit 0 of mode register 3 is set. The default
init table writes that bit from ECC_CTRL.EN (see Initialization). In ECC mode a COL_WR writes all
32 bytes and stores the 16 mask bits of each of its two phases as the check bits of the two words of
that phase, and a COL_RD returns them on ``dfi_rddata_ecc``. Outside ECC mode the mask lanes mask
bytes as usual. Software that writes its own init table must set the bit exactly when EN is set.

The DRAM model's unwritten blocks read as zero data with zero check bits, which is a valid codeword.
Because reset clears the store, every block reads clean until it is written.

Enabling
~~~~~~~~

ECC_CTRL.EN resets to ``ecc_enable``, which must be stable while ``rst_n`` is asserted and until the
first cycle after reset. EN can be written until initialization starts. After INIT_STARTED, a write
of ECC_CTRL that would change EN gets PSLVERR, so the code never changes under stored data. A block
with ``init_auto_start`` high therefore gets ECC from the input alone. The interrupt enables in
ECC_CTRL can be written at any time.

With EN clear, ``dfi_wrdata_mask`` is the byte mask, ``dfi_rddata_ecc`` is ignored, no error is ever
reported and ECC_INJECT cannot be armed. The other ECC registers keep working.

Writes and reads
~~~~~~~~~~~~~~~~

With EN set, every COL_WR carries the check bits of the four words it writes, computed from the data
on ``dfi_wrdata``. A write beat whose strobes are not all set is completed inside the controller by a
read-modify-write (RMW): the block's old data are read and decoded, the new bytes are merged over
them and the whole block is written with new check bits. Its outcome at the ports is the byte merge
of Ordering and visibility, as with ECC off.

A DRAM read of a host beat is decoded word by word. A beat that has a UE in any of its four words
returns RRESP SLVERR, and otherwise OKAY. Each 64-bit word of the beat carries what the decoder gives
it: a word with a UE as read from the DRAM, a word with a CE corrected, and a clean word as read.
Which write's data those words hold follows the rules of Ordering and visibility, as for any read.
The controller does not write a corrected word back on a host read. Patrol scrub does that. A read that
is served from the write buffer (a forwarded read) is not decoded and reports no error.

Software must write a block before it reads it with ECC on, or it reads whatever the device holds.
With the DRAM model, an unwritten block reads as zeros, clean.

Errors
~~~~~~

An error is one 64-bit word read with a nonzero syndrome. It is found by a host read, by the RMW read
of a partial write, or by a scrub read, and it is counted and logged the same way whichever found
it.

============  ==============================================  ==============================================
Found by      Corrected error (CE)                            Uncorrectable error (UE)
============  ==============================================  ==============================================
Host read     OKAY with the corrected data, no write-back     SLVERR for the beat, each word as decoded
RMW read      New bytes merged over the corrected data, the   New bytes merged over the data as read. A word
              block written with valid check bits             that the write's strobes cover fully gets
                                                              valid check bits. Any other word is poisoned
Scrub read    The corrected block written back with valid     No write, the error stays in the DRAM
              check bits (CNT_SCRUB_WB)
============  ==============================================  ==============================================

A poisoned word is written with the merged data and the check bits of that data XOR ``0x03`` (check
bits 0 and 1 inverted). Every later read of it has syndrome ``0x03`` (even weight) and reports a UE,
so a partial write over a bad word never turns it into silent corruption. Fixed poison check bits
would not do: for some data values they decode clean or as a CE. A single-bit error that later hits
a poisoned word can make its syndrome odd, and it may then decode as a CE.

Reporting
~~~~~~~~~

Every error sets ECC_STATUS.CE or ECC_STATUS.UE, adds one to CNT_ECC_CE or CNT_ECC_UE of its
pseudo-channel, and is logged if the log is empty. A block can give up to four errors. The log
(ECC_LOG_ADDR and ECC_LOG_INFO) holds the first error after ECC_STATUS.LOG_VALID was last cleared,
with its pseudo-channel, bank, row and column (the block's DRAM address after the map), the word, the
syndrome, whether it was a UE and what found it. Errors whose data arrive in the same cycle are
taken PC0 first, then in phase order, then lower word first. The other errors of the cycle are
counted but not logged.

``irq`` is high while ECC_STATUS.CE is set with ECC_CTRL.CE_IRQ_EN, or ECC_STATUS.UE with
ECC_CTRL.UE_IRQ_EN, and follows those bits one cycle later. Clearing the status bits (write 1) or
the enables lowers it.

ECC_STATUS, the log, the counters and ``irq`` show an error at most 6 cycles after the cycle in which
the last phase of its block arrives on ``dfi_rddata``. A clearing write of ECC_STATUS clears an error
whose data arrived at least 6 cycles before its access phase. An error whose data arrive in or after
the access phase stays set, and is logged if the write emptied the log. For the cycles in between
either outcome is allowed.

Check-bit injection
~~~~~~~~~~~~~~~~~~~

ECC_INJECT lets software plant an error. A write with ARM set, in its access phase in cycle t, XORs
FLIP into the check bits of word WORD of the first write burst of pseudo-channel PC whose first data
phase is on ``dfi_wrdata`` in cycle t+2 or later. ARM reads 1 until that burst has been sent and
then clears. One bit of FLIP set plants a CE, two bits a UE, on the next read of that word. A write
with ARM clear whose access phase is in cycle t withdraws the pattern from every burst whose first
data phase is in cycle t+2 or later. ARM can be set only while EN is set.

Patrol scrub
~~~~~~~~~~~~

With SCRUB_INTERVAL nonzero and ECC_CTRL.EN set, each pseudo-channel reads every block of its DRAM
in turn, one block every SCRUB_INTERVAL cycles, with the column counting fastest, then the bank,
then the row. A scrub read that finds a CE writes the corrected block back. A clean scrub read and
one that finds a UE write nothing. Every scrub read is counted in CNT_SCRUB and every write-back in
CNT_SCRUB_WB. SCRUB_INTERVAL is 0 (off) after reset. A scrub write keeps no page open for itself
(see Hits and page match).

Scrub writes are read-modify-writes, which exist only with ECC on, so with EN clear the scrub is off
whatever SCRUB_INTERVAL holds. The register can still be written and read.

The pace is set per pseudo-channel. A scrub falls due SCRUB_INTERVAL cycles after the previous one
fell due, or after the scrub was turned on, whether or not the earlier ones have been taken. A due
scrub is owed, below the ports, until its write arbiter takes it (see Ordering with ECC on), and
owed scrubs are taken one at a time, back to back while entries are free. At most 16 scrubs are
owed. While 16 are owed the count goes on, and the next scrub falls due in the cycle one of them is
taken, or at the end of its interval if that comes later. A change of SCRUB_INTERVAL to another
nonzero value keeps the owed scrubs and applies to the scrub that is being counted.

Scrubs are never taken faster than they fall due, so after t cycles of running since the scrub was
turned on at most floor(t / SCRUB_INTERVAL) have been taken. A scrub that waits for entries delays
the later ones only once 16 are owed. If no scrub waits 16 x SCRUB_INTERVAL cycles or more after it
falls due, none is delayed, and in any window of W cycles in which the scrub runs at one interval
the number of scrubs taken is at least floor(W / SCRUB_INTERVAL) - 16 and at most
ceil(W / SCRUB_INTERVAL) + 16. A taken scrub holds an RMW buffer entry at least until its read has
issued, unless its old data are forwarded from a queued full write, so CNT_SCRUB rises by at least
floor(W / SCRUB_INTERVAL) - 24 over such a window when no scrub is forwarded. Waits longer than
that make the walk fall behind the pace and are not made up.

The walk starts at block 0 (row 0, bank 0, column 0) after reset and moves on only when a scrub is
taken, wrapping from the last block to block 0. The walk is the order in which scrubs enter the
write queue. Their reads are scheduled like any other read, so on the DFI scrub reads that are in
the queues together can be reordered (for example the first block of the next bank read before the
last blocks of the previous one), but every block is read exactly once per pass. CNT_SCRUB counts a
scrub read when its column is issued, a fixed number of cycles before the RD is on the DFI, so the
count over a window can differ from the scrub reads seen on the DFI in it by the reads in flight at
its two ends. Turning the scrub off (SCRUB_INTERVAL written with 0, or ECC_CTRL.EN cleared)
withdraws every owed scrub and restarts the count, and the walk resumes at the first block not
taken when the scrub is turned on again.

Scrub does not run before INIT_DONE, and it pauses once SR_REQ is set until the channel is
released after self-refresh exit. A pause withdraws every owed scrub and holds the count, and the
withdrawn scrubs are not made up. A scrub that falls due in power-down wakes the channel, and
power-down is not entered while one is owed.

Row-hammer protection
---------------------

With RH_CTRL.EN set, each pseudo-channel counts the activates of the rows of every bank. When the
count of a row reaches the threshold T (RH_THRESHOLD), the controller closes the bank and sends a
refresh-management command (RFM) that names the row, and the DRAM refreshes the rows around it.
Counts live for one window of W tREFI (RH_WINDOW) and clear at its end. The DRAM model checks the
result against the disturbance bound of section Row disturbance.

Tracker
~~~~~~~

Each bank of each pseudo-channel has a table of E = 64 entries (row, count, valid) and a spillover
count S. The table is kept by the space-saving rule of "Graphene: Strong yet Lightweight Row
Hammer Protection" (Park et al., MICRO 2020). Only ACT commands are counted. Columns, page hits,
PRE, REFPB, REFAB and RFM change nothing. An ACT to row r of bank b updates the table of b:

1. If r is in the table, its count rises by one.
2. Otherwise, if an entry is free, it takes r with the count S + 1.
3. Otherwise, if an entry has the count S, it is replaced by r with the count S + 1.
4. Otherwise S rises by one and r stays untracked.

After step 1, 2 or 3, if the entry's count equals T, a mitigation of (b, r) is owed and the count
is set back to S. Step 4 can raise S to T - 1, the overflow point (see Overflow).

The estimate of a row is its count while it is tracked, and S otherwise. Every count stays between
S and T - 1, and the estimate of a row is at least the number of its ACTs since the later of the
window start and its last mitigation. Which entry step 3 replaces cannot be seen, because an entry
at the count S has the same estimate as an untracked row. A reference model therefore keeps only S
and the set of rows whose count exceeds S, with their counts. In that form an ACT to a row outside
the set adds it with S + 1 when the set holds fewer than E rows. Otherwise S rises by one and the
rows whose count equals the new S leave the set. A row set back at a mitigation leaves the set too.

With RH_CTRL.EN set, two ACTs to one bank are chosen at least four cycles apart, because the bank
takes no ACT while an ACT to it is still in the tracker. This is stricter than the DRAM rules and
can only be seen when tRC is below 16 CK, so the DRAM model does not check it.

Windows
~~~~~~~

Cycle 0 is the first cycle after reset in which ``dfi_init_start`` is high. A tREFI tick falls in
the first cycle c with 4(c + 1) >= j x tREFI, for j = 1, 2 and so on. Window k (k >= 1) ends at
the end of cycle

    E_k = ceil(k x W x tREFI / 4) - 1,

the cycle of tick k x W. At the end of every window, every table and every S of both
pseudo-channels clear. Owed mitigations do not clear. The windows run from cycle 0 to the next
reset, through power-down and self-refresh. With the default registers E_1 is cycle 11,501,567,
about 32 ms after cycle 0.

An ACT is counted in the window of the cycle s in which the scheduler chooses it, D cycles before it
is on the DFI (D is the command delay of section Scheduling). An ACT chosen in cycle s counts in the
window that ends with E_k when s <= E_k - 3, and in the next window otherwise. ACTs chosen in the
last three cycles of a window (s = E_k - 2, E_k - 1 or E_k) therefore count in the next window, on
the cleared table. Seen at the DFI, an ACT in cycle t counts in window k when

    E_(k-1) - 3 + D < t <= E_k - 3 + D,

with E_0 taken as minus infinity. An ACT that counts in window k and owes a mitigation keeps it
after the clear.

Mitigation
~~~~~~~~~~

From the search after its triggering ACT until its RFM is chosen, a bank with an owed mitigation
takes no ACT. A bank therefore owes at most one mitigation at a time. The controller handles it as
a bank whose refresh is urgent, in every policy mode:

- For the page policy the bank is refresh-urgent, so no new hit to it issues, a hold of it runs
  out at once, and the next column to it carries auto-precharge. In open mode no column to it
  issues until the PRE has closed it.
- A PRE closes the bank as soon as tRAS, tRTP and tWR allow. It does not wait for the column of the
  request whose ACT owed the mitigation, which may then need another ACT.
- The RFM follows once the bank is Idle, tRC after its last ACT, and as tRRD_S, tRRD_L and tFAW
  allow. The bank is then Refreshing for tRFM.

The PRE and the RFM are mitigation work in the row priority of section Scheduling, below urgent
refresh work and above everything else. Two states of the refresh schedule hold mitigation work
back (see Refresh):

- While the refresh debt of the pseudo-channel is at POSTPONE_LIMIT, no RFM is chosen. The PRE of
  the bank still goes ahead.
- In all-bank mode, while the REFAB is urgent, neither the PRE nor the RFM is chosen.

The first search that sees the owed mitigation is four cycles after the search that chose the ACT.
An RFM is sent with the bank and the row of its mitigation on the row slot of its pseudo-channel,
and is counted in CNT_RFM. It is not a refresh of the refresh schedule, so it changes no refresh
debt. RFM is always per bank, in all-bank refresh mode too.

When several banks owe a mitigation, their RFMs are sent one at a time. Whenever no RFM is
requested, the lowest owed bank is taken, and it stays requested until its RFM is chosen. The order
between banks depends on internal timing, so tests should check only that every owed mitigation
gets exactly one RFM, with its bank and row, before the next ACT to that bank, and that no other
RFM is sent.

Overflow
~~~~~~~~

When step 4 raises S of a bank to T - 1, the overflow event of its pseudo-channel fires:

- RH_STATUS.OVERFLOW[c] is set,
- CNT_RH_OVERFLOW[c] rises by one,
- ``irq`` rises if RH_CTRL.OVF_IRQ_EN is set.

From then until the window ends, every entry of that bank holds the count T - 1, so every ACT to
the bank reaches T and owes a mitigation at once. Protection still holds, but each ACT then costs a
PRE and tRFM. The event fires at most once per bank and window, and the controller carries on
mitigating every ACT until the window ends.

``irq`` is high while RH_STATUS.OVERFLOW is nonzero with RH_CTRL.OVF_IRQ_EN set, in addition to the
ECC terms of section Reporting, and follows those bits one cycle later. RH_STATUS, the counter and
``irq`` show an event at most 6 cycles after the cycle in which its ACT is on the DFI. A clearing
write of RH_STATUS clears an event whose ACT was on the DFI at least 6 cycles before its access
phase. An event whose ACT is on the DFI 2 or more cycles after the access phase stays set, because
with a command delay of 4 the event can be raised a cycle before its ACT reaches the DFI. For the
cycles in between either outcome is allowed.

Sizing
~~~~~~

The overflow point must not be reached in normal use, and the sizing rule says how large T must be
for that. Let N be the number of ACTs that one bank counts in one window. Take Q as S plus the sum
of the entry counts, with a free entry counted as S. Each step of the update raises Q by one, and a
set-back at a mitigation lowers it. S rises only when every entry exceeds it, so Q >= (E + 1) x S
holds throughout, and with Q <= N this gives S <= N / (E + 1). The overflow point S = T - 1 is
therefore never reached while (T - 1) x (E + 1) > N.

The ACTs of one bank sit on one phase, at least ceil(tRC / 4) cycles apart, and a window is at
most ceil(W x tREFI / 4) cycles long. The most ACTs that one bank can take in a window is

    N_max = floor((ceil(W x tREFI / 4) - 1) / ceil(tRC / 4)) + 1,

and the sizing rule is T > N_max / (E + 1) + 1. For the default timing set and window:

- W x tREFI = 8192 x 5616 = 46,006,272 CK, which is 11,501,568 cycles,
- tRC = 68 CK, which is 17 cycles,
- N_max = floor(11,501,567 / 17) + 1 = 676,563,
- N_max / 65 + 1 = 10,409.7, so T >= 10,410.

The default T of 10,500 meets the rule. RH_THRESHOLD accepts any value from 2 to 16383, and a T that
breaks the rule for the programmed timing set is reported by the overflow event when it is reached.

Enabling
~~~~~~~~

RH_CTRL.EN resets to 1, so the protection is on unless software clears EN before initialization
starts. After INIT_STARTED a write that would change EN gets PSLVERR, and EN is fixed until the
next reset. RH_THRESHOLD, RH_WINDOW and tRFM lock at INIT_STARTED like the timing set.

With EN clear no ACT is counted, no RFM is sent and no bank is held back, and the block behaves as
in release 1.1. No overflow event fires, and CNT_RFM and CNT_RH_OVERFLOW stay at zero. RH_THRESHOLD,
RH_WINDOW and tRFM can still be written and read. The DRAM model checks the disturbance bound only
while EN is set, which holds for the whole time from initialization to the next reset.

Reset, power-down and self-refresh
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reset clears every table, every S, the owed mitigations, the RFM request and the window count. The
DRAM is reset with them, which clears every disturbance count, so no RFM is owed for ACTs made
before the reset. Cycle 0 of the new windows is the next first cycle with ``dfi_init_start`` high.

Power-down and self-refresh are not entered while a mitigation is owed or an ACT is still in the
tracker (chosen within the last three cycles). The hold of the entry stops new columns and ACTs but
not mitigation work, so owed RFMs are sent during the close, and PDE or SRE follows once every bank
is Idle again after tRFM. No ACT is issued in power-down or self-refresh, so no mitigation becomes
owed there. A window that ends in power-down or self-refresh clears the tables as usual.

Meetings on one bank
~~~~~~~~~~~~~~~~~~~~

Where a mitigation meets other work on its bank, the outcome is:

===============================================  ==================================================================
Case                                             Outcome
===============================================  ==================================================================
Mitigation owed, urgent refresh of the same      Both are sent. In a cycle where both can issue the refresh goes
bank                                             first, so PRE (if open), REFPB, and the RFM once the bank is Idle
                                                 again after tRFCpb. The refresh does not stand in for the RFM
Mitigation owed, urgent refresh of another bank  The refresh work goes first in any cycle where both can issue. The
                                                 RFM also waits for tRRD_S, tRRD_L and tFAW after the REFPB, and
                                                 while the refresh debt is at POSTPONE_LIMIT
Mitigation owed, refresh of the bank due but     The refresh takes a bank of the round that is not busy and has no
not urgent                                       queued hits, if there is one. Otherwise the RFM goes first and the
                                                 REFPB follows once the bank is Idle after tRFM
Mitigation owed on a held bank                   The hold runs out at once and the PRE of the mitigation closes the
                                                 bank. That PRE is not counted in CNT_HOLD_PRE
Mitigation owed on a bypass-limited bank         The mitigation is served as usual and the bank stays
                                                 bypass-limited. Its requests are served oldest first after tRFM,
                                                 each ACT counted as usual
Mitigation owed at a direction switch            No hit to the bank issues, so a page that the switch would keep
                                                 open for the other direction closes. The read and the write to it
                                                 reopen it after tRFM with an ACT that is counted
RMW read to a bank with a mitigation owed        Served like a host read after the RFM, with its ACT counted. The
                                                 partial write waits for it, and ordering is unchanged
Scrub read or scrub write-back to such a bank    As an RMW read. Every ACT of a scrub is counted like a host ACT
Power-down requested with a mitigation owed      PDE waits. The close sends the PRE and the RFM, and PDE follows
                                                 with every bank Idle after tRFM
Self-refresh requested with a mitigation owed    As power-down. SRE follows the RFM and tRFM
All-bank refresh mode                            RFM stays per bank. While a REFAB is urgent no RFM is chosen,
                                                 so the REFAB (after PREA) goes first and the RFM follows tRFCab
                                                 later. Below the urgent level a pseudo-channel with a mitigation
                                                 owed is not ready for REFAB, so the RFM goes first and both
                                                 pseudo-channels refresh together after it
Mitigations owed on several banks                One RFM at a time, the lowest owed bank first whenever no RFM is
                                                 requested
Window end with an ACT in the tracker            Chosen in cycle s <= E_k - 3: counted in the ending window and
                                                 cleared with it, and a mitigation it owes stays owed. Chosen
                                                 later: counted in the new window with the count 1, which never
                                                 owes a mitigation because T >= 2
Window end with a mitigation owed                The mitigation stays owed and its RFM is sent as usual
Reset with a mitigation owed                     The mitigation is dropped with the tables, and the DRAM reset
                                                 clears every disturbance count
===============================================  ==================================================================

Registers
---------

The registers sit on APB4 in the ``clk`` domain. Every transfer completes in its access phase with no
wait state (``apb_pready`` is 1). ``apb_pstrb`` is ignored, and bits 1 to 0 of ``apb_paddr`` are
ignored. An access with PSLVERR has no effect, so a rejected write leaves every field of the register
unchanged. These cases give PSLVERR:

- any access to an address not listed below (reads return 0),
- a write to a read-only register,
- a write to a locked register after STATUS.INIT_STARTED is set,
- a write whose value breaks the register's own rule, given in its table.

Reserved bits read 0 and ignore writes. A field marked W1 acts when written with 1 and reads 0. A
field marked W1C reads its value and is cleared by a write of 1. A change of a writable field takes
effect in the cycle after the access phase.

ID (0x000)
~~~~~~~~~~

=====  ======  ==========  ======  ==========================
Field  Bits    Reset       Access  Meaning
=====  ======  ==========  ======  ==========================
ID     [31:0]  0x53420100  RO      Block identification
=====  ======  ==========  ======  ==========================

CTRL (0x004)
~~~~~~~~~~~~

==========  ====  =====  ======  ======================================================================
Field       Bits  Reset  Access  Meaning
==========  ====  =====  ======  ======================================================================
INIT_START  [0]   0      W1      Starts initialization. Ignored once INIT_STARTED is set
SR_REQ      [1]   0      RW      Requests self-refresh while set (see Self-refresh)
CNT_CLEAR   [2]   0      W1      Clears every counter, the cycle counter included
CNT_FREEZE  [3]   0      RW      Every counter holds its value while set
==========  ====  =====  ======  ======================================================================

Writable at any time. No value gives PSLVERR.

STATUS (0x008)
~~~~~~~~~~~~~~

============  ====  =====  ======  ===============================================================
Field         Bits  Reset  Access  Meaning
============  ====  =====  ======  ===============================================================
INIT_STARTED  [0]   0      RO      Initialization has been started, locked registers are locked
INIT_DONE     [1]   0      RO      The init table has completed and the AXI ports are open
PD_ACTIVE     [2]   0      RO      In power-down, between PDE and PDX on the DFI
SR_ACTIVE     [3]   0      RO      In self-refresh, between SRE and SRX on the DFI
============  ====  =====  ======  ===============================================================

A read whose access phase is in cycle a returns PD_ACTIVE set exactly when the last of PDE and PDX
on the DFI in a cycle before a was PDE, and SR_ACTIVE likewise for SRE and SRX. So a read in the
cycle of the command still returns the old value, and a read in the next cycle the new one.
INIT_DONE is clear in a read whose access phase is in or before the cycle that holds T0 (section
Refresh) of the later pseudo-channel, and set in a read two or more cycles after that cycle. A read
in the cycle between can return either value.

POLICY (0x010)
~~~~~~~~~~~~~~

============  ======  =====  ======  ============================================================
Field         Bits    Reset  Access  Meaning
============  ======  =====  ======  ============================================================
MODE          [1:0]   1      RW      0 closed, 1 adaptive, 2 open
BYPASS_LIMIT  [7:4]   8      RW      Bypasses after which a bank becomes bypass-limited
HOLD          [13:8]  16     RW      Cycles a page is held open for a pending match alone (0 to
                                     63), 0 turns the pending match off
============  ======  =====  ======  ============================================================

Writable at any time. PSLVERR when MODE is 3 or BYPASS_LIMIT is 0. A request whose count already
reaches a lowered limit makes its bank bypass-limited in the next cycle. The reset value of HOLD
covers the port stages of section Bursts and beats twice over, so a beat that waits a few cycles
for its arbiter still finds its page open.

WATERMARK (0x014)
~~~~~~~~~~~~~~~~~

=======  ======  =====  ======  ==================================================
Field    Bits    Reset  Access  Meaning
=======  ======  =====  ======  ==================================================
WQ_LOW   [6:0]   16     RW      A watermark write batch ends at or below this level
WQ_HIGH  [14:8]  48     RW      A watermark write batch starts at or above this level
=======  ======  =====  ======  ==================================================

Writable at any time. PSLVERR when WQ_LOW >= WQ_HIGH or WQ_HIGH > 64.

BATCH (0x018)
~~~~~~~~~~~~~

===============  ======  =====  ======  ==============================================
Field            Bits    Reset  Access  Meaning
===============  ======  =====  ======  ==============================================
MIN_READ_BATCH   [6:0]   16     RW      Reads a read batch issues before the read guard
MAX_WRITE_BATCH  [14:8]  32     RW      Writes after which a batch ends if reads wait
===============  ======  =====  ======  ==============================================

Writable at any time. PSLVERR when either field is 0 or above 64.

PORT_WEIGHT (0x01C)
~~~~~~~~~~~~~~~~~~~

========  ===========  =====  ======  ======================================
Field     Bits         Reset  Access  Meaning
========  ===========  =====  ======  ======================================
WEIGHT_p  [4p+3:4p]    1      RW      Round-robin weight of port p (1 to 15)
========  ===========  =====  ======  ======================================

Reset value 0x00001111. Writable at any time. PSLVERR when any weight is 0.

PORT_QOS (0x020)
~~~~~~~~~~~~~~~~

========  =====  =====  ======  ==================================================
Field     Bits   Reset  Access  Meaning
========  =====  =====  ======  ==================================================
QOS_HIGH  [3:0]  8      RW      AxQOS at or above this value is the high class
========  =====  =====  ======  ==================================================

Writable at any time. No value gives PSLVERR.

REFRESH (0x024)
~~~~~~~~~~~~~~~

==============  =======  =====  ======  ===================================================
Field           Bits     Reset  Access  Meaning
==============  =======  =====  ======  ===================================================
ALL_BANK        [0]      0      RW      1 all-bank refresh, 0 per-bank refresh
POSTPONE_LIMIT  [12:8]   8      RW      Largest refresh debt
PULLIN_LIMIT    [20:16]  4      RW      Largest number of refreshes pulled in
==============  =======  =====  ======  ===================================================

PSLVERR when POSTPONE_LIMIT is 0 or above 16, or PULLIN_LIMIT is above 16. Write it before
INIT_START or while SR_ACTIVE is set (see Refresh).

POWER (0x028)
~~~~~~~~~~~~~

=========  =======  =====  ======  ==================================================
Field      Bits     Reset  Access  Meaning
=========  =======  =====  ======  ==================================================
PD_ENABLE  [0]      1      RW      Idle power-down enabled
PD_IDLE    [31:16]  256    RW      Idle cycles before power-down entry
=========  =======  =====  ======  ==================================================

Writable at any time. No value gives PSLVERR.

TIMING[i] (0x040 + 4i, i = 0 to 23)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====  ======================  ===============  ======  ==========================================
Field  Bits                    Reset            Access  Meaning
=====  ======================  ===============  ======  ==========================================
VALUE  [7:0], [9:0] or [15:0]  default set      RW      Parameter i of the timing set, in CK
=====  ======================  ===============  ======  ==========================================

The index i, the field width and the reset value of each parameter are given in the default timing
set table. Locked after INIT_STARTED. Addresses 0x0A0 to 0x0BC are unmapped.

MAP_SEL[k] (0x0C0 + 4k, k = 0 to 6)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Word k holds the 5-bit selects of address fields 4k to 4k+3 at bits [4:0], [12:8], [20:16] and
[28:24]. The fields are numbered 0 pc, 1 bg[0], 2 bg[1], 3 ba[0], 4 ba[1], 5 to 9 col[0] to col[4],
and 10 to 24 row[0] to row[14]. Word 6 holds row[14] at [4:0] only. A select s takes block address
bit a[s].

====  ===================================  ==========
Word  Fields                               Reset
====  ===================================  ==========
0     pc, bg[0], bg[1], ba[0]              0x08070600
1     ba[1], col[0], col[1], col[2]        0x03020109
2     col[3], col[4], row[0], row[1]       0x0B0A0504
3     row[2] to row[5]                     0x0F0E0D0C
4     row[6] to row[9]                     0x13121110
5     row[10] to row[13]                   0x17161514
6     row[14]                              0x00000018
====  ===================================  ==========

Locked after INIT_STARTED. PSLVERR when a select of the word is above 24.

MAP_HASH[i] (0x0E0 + 4i, i = 0 to 3) and MAP_CTRL (0x0F0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  ======  ======  ======  ==============================================
Field          Bits    Reset   Access  Meaning
=============  ======  ======  ======  ==============================================
MAP_HASH[0]    [14:0]  0x0000  RW      Row bits folded into ba[0]
MAP_HASH[1]    [14:0]  0x7FFF  RW      Row bits folded into ba[1]
MAP_HASH[2]    [14:0]  0x0000  RW      Row bits folded into bg[0]
MAP_HASH[3]    [14:0]  0x0000  RW      Row bits folded into bg[1]
HASH_EN        [0]     1       RW      Bank hash enabled (MAP_CTRL)
=============  ======  ======  ======  ==============================================

Locked after INIT_STARTED. No value gives PSLVERR.

INIT[e] (0x100 + 8e and 0x104 + 8e, e = 0 to 15)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ====  =======  =====  ======  ==========================================================
Field    Word  Bits     Reset  Access  Meaning
=======  ====  =======  =====  ======  ==========================================================
CMD      0     [3:0]    table  RW      Command, row_cmd_e value: 0 NOP, 3 PREA, 5 REFAB, 6 MRS
PC_MASK  0     [5:4]    table  RW      Bit c sends the command to PCc
BANK     0     [11:8]   table  RW      Mode register number for MRS
LAST     0     [12]     table  RW      Last entry of the sequence
ADDR     0     [30:16]  table  RW      Opcode for MRS
WAIT_CK  1     [15:0]   table  RW      CK to wait after the command
=======  ====  =======  =====  ======  ==========================================================

The reset values form the default init table (word 0 of entries 0 to 7 reads 0x30, 0x33, 0x36,
0x136, 0x236, 0x336, 0x35 and 0x1035, and entries 8 to 15 read 0). Both words are locked after
INIT_STARTED. PSLVERR when CMD is not 0, 3, 5 or 6.

ECC_CTRL (0x240)
~~~~~~~~~~~~~~~~

=========  ====  ================  ======  =====================================================
Field      Bits  Reset             Access  Meaning
=========  ====  ================  ======  =====================================================
EN         [0]   ``ecc_enable``    RW      SEC-DED on (see SEC-DED)
CE_IRQ_EN  [4]   0                 RW      ECC_STATUS.CE raises ``irq``
UE_IRQ_EN  [5]   0                 RW      ECC_STATUS.UE raises ``irq``
=========  ====  ================  ======  =====================================================

PSLVERR after INIT_STARTED when the write would change EN. The interrupt enables are never locked.

ECC_STATUS (0x244)
~~~~~~~~~~~~~~~~~~

=========  ====  =====  ======  ===========================================================
Field      Bits  Reset  Access  Meaning
=========  ====  =====  ======  ===========================================================
CE         [0]   0      W1C     A corrected error was found
UE         [1]   0      W1C     An uncorrectable error was found
LOG_VALID  [2]   0      W1C     The log holds an error. Clearing it empties the log
=========  ====  =====  ======  ===========================================================

No value gives PSLVERR.

ECC_LOG_ADDR (0x248) and ECC_LOG_INFO (0x24C)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========  ============  =======  =====  ======  ==================================================
Field     Register      Bits     Reset  Access  Meaning
========  ============  =======  =====  ======  ==================================================
COL       ECC_LOG_ADDR  [4:0]    0      RO      Column of the block
BANK      ECC_LOG_ADDR  [11:8]   0      RO      Bank {bank group, bank} of the block
ROW       ECC_LOG_ADDR  [30:16]  0      RO      Row of the block
PC        ECC_LOG_ADDR  [31]     0      RO      Pseudo-channel
SYNDROME  ECC_LOG_INFO  [7:0]    0      RO      Syndrome of the word
WORD      ECC_LOG_INFO  [9:8]    0      RO      Word of the block (bytes 8 x WORD to 8 x WORD + 7)
UE        ECC_LOG_INFO  [12]     0      RO      1 uncorrectable, 0 corrected
SOURCE    ECC_LOG_INFO  [17:16]  0      RO      0 host read, 1 RMW read, 2 scrub read
========  ============  =======  =====  ======  ==================================================

The fields keep the last error logged and have no meaning while ECC_STATUS.LOG_VALID is clear.

ECC_INJECT (0x250)
~~~~~~~~~~~~~~~~~~

=====  =======  =====  ======  ==================================================================
Field  Bits     Reset  Access  Meaning
=====  =======  =====  ======  ==================================================================
FLIP   [7:0]    0      RW      Pattern XORed into the check bits
WORD   [9:8]    0      RW      Word of the burst that takes the pattern
PC     [12]     0      RW      Pseudo-channel whose next write burst takes the pattern
ARM    [16]     0      RW      Injection pending. Clears when the burst has been sent
=====  =======  =====  ======  ==================================================================

PSLVERR when ARM is written with 1 while ECC_CTRL.EN is clear. See Check-bit injection.

SCRUB_INTERVAL (0x254)
~~~~~~~~~~~~~~~~~~~~~~

========  ======  =====  ======  ===============================================================
Field     Bits    Reset  Access  Meaning
========  ======  =====  ======  ===============================================================
INTERVAL  [23:0]  0      RW      Cycles between scrub reads of a pseudo-channel, 0 = scrub off.
                                 No effect while ECC_CTRL.EN is clear
========  ======  =====  ======  ===============================================================

No value gives PSLVERR. Addresses 0x258 and 0x25C are unmapped.

RH_CTRL (0x280)
~~~~~~~~~~~~~~~

==========  ====  =====  ======  ==========================================================
Field       Bits  Reset  Access  Meaning
==========  ====  =====  ======  ==========================================================
EN          [0]   1      RW      Row-hammer protection on (see Row-hammer protection)
OVF_IRQ_EN  [4]   0      RW      RH_STATUS.OVERFLOW raises ``irq``
==========  ====  =====  ======  ==========================================================

PSLVERR after INIT_STARTED when the write would change EN. OVF_IRQ_EN is never locked.

RH_THRESHOLD (0x284)
~~~~~~~~~~~~~~~~~~~~

=====  ======  =====  ======  ===============================================================
Field  Bits    Reset  Access  Meaning
=====  ======  =====  ======  ===============================================================
T      [13:0]  10500  RW      Count of a row at which a mitigation is owed (see Sizing)
=====  ======  =====  ======  ===============================================================

Locked after INIT_STARTED. PSLVERR when the written 32-bit value is below 2 or above 16383.

RH_WINDOW (0x288)
~~~~~~~~~~~~~~~~~

=====  ======  =====  ======  ===============================================================
Field  Bits    Reset  Access  Meaning
=====  ======  =====  ======  ===============================================================
W      [15:0]  8192   RW      Window length in tREFI, after which every table clears
=====  ======  =====  ======  ===============================================================

Locked after INIT_STARTED. PSLVERR when the written 32-bit value is 0 or above 65535.

RH_STATUS (0x28C)
~~~~~~~~~~~~~~~~~

========  =====  =====  ======  ================================================================
Field     Bits   Reset  Access  Meaning
========  =====  =====  ======  ================================================================
OVERFLOW  [1:0]  0      W1C     Bit c: a bank of PCc reached the overflow point (see Overflow)
========  =====  =====  ======  ================================================================

No value gives PSLVERR.

Counters
~~~~~~~~

Every counter is read-only and 32 bits wide and wraps, except the 64-bit cycle counter. A read of
CNT_CYCLE_LO captures the upper half, which the next read of CNT_CYCLE_HI returns. CTRL.CNT_CLEAR
sets every counter to zero in the cycle after the write, and events of that cycle are lost.
CNT_FREEZE acts one cycle later than CNT_CLEAR. The events lost are those of the second cycle after
the access phase of the write that sets it, through those of the cycle after the access phase of the
write that clears it. An event
is counted a fixed number of cycles from its command on the DFI. A read of CNT_ACT or
CNT_RFM whose access phase is in cycle a includes a command that reaches the DFI in cycle t exactly
when a >= t + 4 - D, with D the command delay of section Scheduling.

==================  ======================  ================================================================
Register            Address                 Counts
==================  ======================  ================================================================
CNT_CYCLE_LO, _HI   0x200, 0x204            Cycles since reset, 64 bits
CNT_BYPASS[c]       0x210 + 16c             Cycles in which a column of PCc issued as a bypass (at most one
                                            per cycle)
CNT_DISABLE[c]      0x214 + 16c             Cycles in which a bank of PCc became bypass-limited (at most one
                                            per cycle, refresh-urgent banks not counted)
CNT_BUSY[c]         0x218 + 16c             DFI data phases of PCc that its RD and WR commands occupy, two per
                                            command (forwarded reads not counted)
CNT_ECC_CE[c]       0x260 + 16c             Words of PCc read with a corrected error
CNT_ECC_UE[c]       0x264 + 16c             Words of PCc read with an uncorrectable error
CNT_SCRUB[c]        0x268 + 16c             Scrub reads of PCc
CNT_SCRUB_WB[c]     0x26C + 16c             Scrub write-backs of PCc
CNT_HOLD_PRE[c]     0x21C + 16c             PRE commands of PCc chosen because the hold of their bank ran
                                            out (see Hold limit)
CNT_ACT[c][b]       0x400 + 64c + 4b        ACT commands to bank b of PCc
CNT_HIT[c][b]       0x500 + 64c + 4b        RD and WR commands to bank b of PCc that are not the first column
                                            since the bank's last ACT
CNT_RFM[c]          0x290 + 8c              RFM commands of PCc
CNT_RH_OVERFLOW[c]  0x294 + 8c              Overflow events of PCc (at most one per bank and window)
==================  ======================  ================================================================

The ECC counters count an error a fixed number of cycles after its data arrive (see Reporting), and
the scrub counters when the scrub's read or write-back is issued. CNT_RFM counts an RFM like
CNT_ACT counts an ACT. CNT_RH_OVERFLOW counts events, with the timing given under Overflow.
Addresses 0x2A0 to 0x3FC are unmapped.

Performance targets
-------------------

The targets and their workloads are fixed here before any measurement and are not changed by results.

Common conditions
~~~~~~~~~~~~~~~~~

- Default registers except POLICY.MODE as stated, default timing set, PHY delay D = 0.
- All four ports active. RREADY and BREADY are always high. AxQOS is 0 and ``port_urgent`` is low.
- Every burst uses AxSIZE 5. A write beat carries random data and all 32 strobes set.
- Each port has its own generator, ``std::mt19937_64`` seeded with 16 x seed + p, where seed is the
  test's seed. A draw in [0, N) is the next 64-bit output modulo N.
- Targets 2 to 4 are measured on seed 1. Target 1 is measured on seeds 1 to 64 and 88498, and must
  hold on each of them.
- A port keeps at most 32 read beats outstanding (AR accepted, R not yet returned) and at most 32
  write beats outstanding (AW accepted, B not yet returned), and otherwise issues as fast as the
  handshakes allow.
- Traffic starts once STATUS.INIT_DONE reads 1. Warm-up is the 2,000 cycles after the first AR or AW
  handshake, and the measurement window is the 20,000 cycles after warm-up.
- The harness measures at the ports and the DFI. The counters are read as a cross-check only.

Workloads and targets
~~~~~~~~~~~~~~~~~~~~~

1. **Streaming reads.** Each port draws a base of 4 KB x draw(2^18) and reads 256-byte INCR bursts
   (AxLEN 7) at consecutive addresses from it, wrapping at 1 GiB. Burst n of a port uses ID
   n mod 4. Adaptive mode. Target: at least 85% of the DFI data phases of the window carry data,
   counting a phase of pseudo-channel c as busy when ``dfi_rddata_valid[c]`` or ``dfi_wrdata_en[c]``
   is high (out of 2 x 4 x 20,000 phases).
2. **Temporal-locality mix.** Each port emits runs. A run draws a block address B and a length L in 4
   to 16. Its L accesses go to B with the block address bits that the map selects for the column
   (MAP_SEL col[4:0]) set to a column drawn anew for each access, so every access of the run is to
   one DRAM page whatever the map. After each run access, with probability 1/4, one random access
   follows, to a block drawn again while it maps to the run's bank in the run's pseudo-channel.
   Every access is one beat (AxLEN 0), a read with probability 3/4 and a write otherwise, with an ID
   drawn in 0 to 63. A new run draws its block, then its length. Each access then draws its column
   (run accesses only), its kind, its ID, the data of a write (four 64-bit draws, lowest word and
   byte first), and finally the draw that decides a follower. A follower draws its block before its
   kind. The draws are draw(2^25) for a block, 4 + draw(13) for a length, draw(32) for a column,
   draw(4) for a kind (a write when 0), draw(64) for an ID and draw(4) for a follower (one follows
   when 0). The same seed runs in closed and in adaptive mode. Targets: adaptive mode issues at most 40% of the activates per completed beat of closed mode, and completes at least
   1.3 times as many beats in the window (R handshakes plus write beats whose B returned).
3. **Uniform random reads.** Each port reads single 32-byte beats (AxLEN 0) at blocks drawn uniformly
   in [0, 1 GiB), with IDs drawn in 0 to 63. Each access draws its block, then its ID. The same seed runs in closed and in adaptive mode.
   Target: adaptive mode returns at least 97% of the read beats of closed mode in the window.
4. **Bypass limit and latency.** Ports 0 to 2 read single beats at random columns of one page (PC0,
   bank b, row X) with 16 beats outstanding each. Every 1,000 cycles port 3 reads one beat of bank b
   at another row, 50 times. The workload runs from reset once for each BYPASS_LIMIT of 1, 4, 8 and
   15 (``bypass_limit_1`` to ``bypass_limit_15``). Target: for each port 3 read r, the RD commands
   to bank b at a row other than r's that issue after AR(r) and before the column of r, and belong
   to beats whose AR handshake is at least 8 cycles after AR(r), number at most BYPASS_LIMIT. In
   every test the bound checker of the queues asserts that no request's bypass count exceeds
   BYPASS_LIMIT, and every test that meets the assumptions of the next section checks every read
   beat against the latency bound, workloads 1 to 4 included.

Read path budget
~~~~~~~~~~~~~~~~

Streaming is bound by the cap of 32 outstanding read beats per port as much as by the DRAM. By
Little's law a port with N beats outstanding receives N/L beats per cycle when the mean latency from
AR handshake to R handshake is L. Target 1 needs 0.85 beats per cycle on every port, so L must
average at most 32 / 0.85 = 37.6 cycles with the cap full. The workload sends its next burst only
when all eight beats fit under the cap, so a port holds 24 to 32 beats, about 28.5 on average, and
the mean over every beat must be at most about 28.5 / 0.85 = 33.5 cycles. ``perf_stream`` prints
its loaded mean beside this budget.

The stages of an unloaded page-hit read are:

===============================  ======  ==========================================================
Stage                            Cycles  Reason
===============================  ======  ==========================================================
Burst load                       1       The burst is written into the splitter at its AR handshake,
                                         or into the AR FIFO while the splitter is busy. ARREADY
                                         comes from the FIFO level, not from the splitter
Split and address map            1       Two beats per cycle, one per pseudo-channel, so beat k of a
                                         256-byte burst leaves k/2 cycles (rounded down) after beat
                                         0. Both beats are decoded and registered in the port's beat
                                         buffer of their pseudo-channel
Return-slot reservation and      1       A beat takes its return-buffer slot, in AR order, in the
port arbitration                         cycle in which it asks for its grant, so the R order cannot
                                         deadlock. Grant from registered credits into the insert lane
Queue insert                     1       CAM write with the hit bit from the open-row table, queue
                                         view registered
Column search                    1       The search reads registered state only, so the picks are
                                         registered before any unit acts on them
Issue registers                  1       The picks are the commands. They go to the DFI command
                                         register directly, with bank, row and column from the
                                         queue view, while the payload (ID, return slot,
                                         write-buffer slot) is read beside them
Read latency (RL)                6       24 CK in the DRAM
DFI capture and cut-through      1       Read data is registered once on arrival. In the next
                                         cycle the SEC-DED decoder checks each 64-bit word (with
                                         ECC on), the phases are packed two to a beat, the oldest
                                         issue cycle leaves with its fill notice, and a beat that
                                         is its port's next beat under the R rules is written into
                                         the R FIFO at once
R FIFO                           1       R is driven from registers
Total, AR to R                   14      AR to RD 6, RD to R 8
===============================  ======  ==========================================================

The cut-through only chooses where the data of a beat comes from. Every beat is still written to
the return buffer, and the port's R selector names its next beat from registered state under every
R rule (ID order, burst start, no interleaving). A beat takes the buffer path instead when another
beat is ahead of it on R, when a beat read from the buffer is still on its way to the R FIFO, or
when the R FIFO is full. That path adds 3 cycles (return-buffer write and pick, buffer read, R FIFO
write), or 4 for the first beat of an ID that the port has not been returning, which waits one more
cycle for the head preselect.

The column search and the issue registers are the command delay D of section Scheduling (2 cycles
with the default WL). Row commands, read and write columns and write data always move together, so
their CK spacing on the DFI is the one the scheduler checked.

R carries one beat per cycle, so the mean beat of an unloaded 256-byte burst trails its first beat
by 3.5 cycles. That leaves about 33.5 - 14 - 3.5 = 16 cycles for every wait in the ports, the
queues, the DRAM and on R, while the data bus and each port's R channel are 85% busy.

Measured by ``perf_stream`` in ``make test`` (seed 1, default map, first AR handshake 4 cycles after
the cycle that holds T0), with the page-match lookahead, the two-beat splitter, the direct command
path, the return cut-through and the refresh target steered off the banks ahead of the ports:

=======================================================  ====================================
Measure                                                  Value
=======================================================  ====================================
Unloaded page-miss read, AR to R (AR to RD)              19 cycles (11)
Unloaded page-hit read, AR to R (AR to RD)               14 cycles (6)
Loaded mean over the window                              27.9 cycles, 78,989 beats
Beats per port before the queue, queued, after RD        7.4, 5.9, 14.2
DFI data phases busy                                     98.74%
Column commands per pseudo-channel per cycle             1.975 (PC0 and PC1)
Activates, and those that reopen the last closed row     2,786 and 318 (28.4 columns per ACT)
Reopening activates inside a pair of bursts, across      191, 127
PREs from expired holds (CNT_HOLD_PRE)                   0
=======================================================  ====================================

Release 1.0 measured 67.59%, a loaded mean of 42.3 cycles and 7,200 reopening activates of 10,274.
The unloaded page hit is 8 cycles shorter. With the previous default map (map 1 of section Choice of
the default map) the same RTL measured 80.24% and a loaded mean of 35.0 cycles, 1.5 cycles over the
budget. The loaded mean is now 5.6 cycles under it.

Idle data phases
~~~~~~~~~~~~~~~~

``perf_stream`` gives each column slot (two per pseudo-channel per cycle, two data phases each) that
carries no RD or WR one cause. It sees only the ports and the DRAM model. A read beat counts as
queued from the first cycle in which it could issue unloaded until its RD. That cycle is its split
cycle plus the unloaded page-hit delay from AR to RD, with up to two beats of a burst split per port
and cycle, one per pseudo-channel. The causes are tested in this order:

1. No read is queued in the pseudo-channel.
2. Write or turnaround: a WR of the pseudo-channel was placed within WL + 2 + tWTR_L CK before the
   slot.
3. Refresh, bank not open or bank in tRCD, by the queued read closest to issue: its bank is in tRFC,
   or closed or open to another row, or open to its row but within tRCD.
4. tCCD_L: every ready read (bank open to its row, tRCD met) is in the bank group of the other slot
   of the cycle or of slot 1 of the cycle before.
5. Two reads from one port: the remaining ready reads belong to the port of the other slot's read.
6. Ready, not issued: anything else, such as return credits or the pick itself.

=========================  ==========  ==========
Cause (share of phases)    PC0         PC1
=========================  ==========  ==========
No read queued             0.00%       0.00%
Write or turnaround        0.00%       0.00%
Refresh                    0.00%       0.00%
Bank not open              0.03%       0.04%
Bank in tRCD               0.20%       0.18%
tCCD_L, one bank group     0.79%       0.72%
Two reads from one port    0.00%       0.00%
Ready, not issued          0.25%       0.33%
=========================  ==========  ==========

Seed 1 gives 98.74%. Under the default map a port stays on one page per pseudo-channel for
eight bursts, and the lookahead keeps that page open between them, so only 318 of the 2,786
activates reopen the row last closed in their bank. The largest cause left is tCCD_L: two ports
whose streams are in one bank group of a pseudo-channel share its one column per cycle until one of
them moves on. The figures of the previous default map, of the other maps tried, of the other
seeds and of other start cycles are in section Choice of the default map.

Read latency bound
------------------

The latency of a read beat is the number of cycles from its AR handshake to its R handshake. The
bound below is derived from the registers and the timing set only, before any measurement. It holds
under these assumptions:

- default registers (per-bank refresh) and default timing set, PHY delay D = 0,
- RREADY always high,
- at most 32 read beats outstanding per port, so at most 128 in the block,
- no urgency, equal QoS and equal port weights,
- no self-refresh request and no register write during the run (power-down is allowed),
- RH_CTRL.EN clear (the bound with the protection on is derived under With row-hammer protection
  on).

Derivation, per read beat r of bank b in pseudo-channel c:

1. One request costs at most S = 109 CK of service on one bank: ACT to its column (tRCD 20), column
   to PRE (69), PRE to ACT (tRP 20). Without a hold, a write needs WL + 2 + tWR = 34 CK from WR to
   PRE, more than tRAS - tRCD = 28, and a read less. A column can also leave its bank held for HOLD
   = 16 cycles (see Hold limit). The hold runs out 1 + HOLD cycles after the column is chosen, and
   both commands take the same command delay, so the PRE reaches the DFI at most 4 x (HOLD + 1) + 1 =
   69 CK after the column (the extra CK is the row phase of PC1 after its first column phase). We
   charge this hold to every request, which covers the hold before each bypass and the final close
   before r. We assume every request is served one after another on bank b, which is the slowest
   case, because requests to other banks overlap and the activate limits (one ACT per 6 CK under
   tFAW) are far below S.
2. Reads served in pseudo-channel c before r: at most 127 that entered the queue before r (every other
   outstanding read beat), plus at most 8 younger hits that bypass r. With r, 136 reads cost
   136 x 109 = 14,824 CK.
3. Each read batch serves at least 16 reads before a write batch may start while r is eligible, so
   136 reads meet at most 9 write batches. While r waits on a write, that write can sit behind up to
   63 older writes, which takes at most 2 more batches. Each of the 11 write batches issues at most 32
   writes because r waits, and costs at most 32 x 109 + 20 (tRTW) + 22 (WL + 2 + tWTR_L) = 3,530
   CK, which gives 38,830 CK.
4. Bank b is refreshed once per round of 16 intervals (5,616 CK), and postponement and pull-in can
   bring two refreshes of one bank together, so a window of W CK holds at most W/5,616 + 2 rounded up
   refreshes of b. Each costs at most S + tRFCpb + tRP = 359 CK. With W = 53,654 + 359 n, n = 13
   refreshes fit (W = 58,321 CK, 10.38 rounds, 11 + 2 = 13), adding 4,667 CK.
5. Steps 2 to 4 total 58,321 CK, which is 14,581 cycles. The scheduler picks each command one cycle
   before it issues, and a bank given an ACT, PRE, auto-precharge or refresh takes nothing in the
   next pick. Under the default timing set the command that follows those on the same bank is at
   least 20 CK (five cycles) later anyway, so the early pick delays no command of steps 1 to 4.
6. Before r enters the queue its port splits at most 31 older beats at one per cycle, and r enters
   within 8 cycles of its turn: 40 cycles. A power-down exit adds at most 4 cycles (PDX and tXP).
7. After r's pick: one cycle in the issue registers, then the command pipeline, RL + 2 = 26 CK,
   data assembly and the return buffer take at most 17 cycles, and at most 31 other beats of the
   port leave on R before r: 48 cycles. Older beats of the same ID in the other pseudo-channel have
   earlier AR handshakes and the same bound, so they add nothing.

The bound is 40 + 4 + 14,581 + 48 = 14,673 cycles, and the harness checks 14,673 cycles (40.8 us).
It is deliberately loose, because it assumes every request lands on one bank after a write to
another row. With the PHY delay D the bound grows by D/4 cycles rounded up.

Self-refresh entry follows the same reasoning with no new inserts: at most 64 reads and 64 writes per
pseudo-channel cost 128 x 109 = 13,952 CK, batch turnarounds at most 168 CK, refreshes at most
4 x 359 = 1,436 CK, and the final close and read data at most 115 CK (80 CK and a hold of the last
page), so SRE is placed within 3,918 cycles of the SR_REQ write plus a few pipeline cycles. Beats
that wait at the ports during the drain still count as pending, so every page can be held. The
harness checks 4,200 cycles.

With ECC on
~~~~~~~~~~~

With ECC_CTRL.EN set, partial writes and scrub writes add RMW reads, and a write batch can end
before the write that r waits on has issued. The bound is derived again from the steps above, with
the same assumptions, any SCRUB_INTERVAL, and the 8 RMW buffer entries of a pseudo-channel.

- Step 2 gains the RMW reads older than r. An RMW read enters ahead of every host read inserted
  after it, so the RMW reads older than r are those of the writes that hold an RMW buffer entry
  when r enters, at most 8. Younger RMW reads, scrub reads included, pass r only as hits, which the
  8 bypasses of step 2 already count. With r, 144 reads.
- Step 3 serves 144 reads, which meet at most 9 write batches, and the write W that r waits on still
  sits behind at most 63 older writes (2 batches). A batch can also end because no write is
  issuable while W is still queued. Every write ahead of W that is not issuable then waits for its
  old data, directly or through its WAW wait, and holds an RMW buffer entry, so at most 8 writes
  (W included) can end a batch this way. The next read batch serves the RMW read that is missing
  unless it first serves 16 reads, which step 2 counts. Each such write adds at most one batch,
  so 19 write batches.
- Step 4 covers the longer window in the same way.
- Step 7 gains one cycle for the decoder in the read return.

Scrub writes are RMW writes, so they are counted among the 8 buffer entries and the writes of each
batch, and completions take no data-bus time. With S, the batch cost and the refresh cost of steps
1, 3 and 4 as revised for the hold (109, 3,530 and 359 CK):

============================================  ==========
Term                                          CK
============================================  ==========
144 reads x 109                               15,696
19 write batches x 3,530                      67,070
18 refreshes x 359 (W = 89,228 CK, 16 + 2)    6,462
Steps 2 to 4                                  89,228
============================================  ==========

Steps 2 to 4 take 89,228 CK, which is 22,307 cycles. With 40 cycles before the queue, 4 for a
power-down exit and 49 after the pick, the bound with ECC on is 22,400 cycles (62.2 us). The ECC
tests whose runs meet these assumptions check every read against it (``ecc_rmw_random_mix`` and the
tests of E2, E3 and M1, among others).

Self-refresh entry with ECC on drains the same 64 reads and 64 writes per pseudo-channel, because
the RMW reads of the queued writes are among the queued reads, and scrub pauses once SR_REQ is
seen. The 8 RMW writes can add 8 turnarounds of at most 42 CK, so SRE follows 84 cycles later than
with ECC off at most.

With row-hammer protection on
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures above hold with RH_CTRL.EN clear. With EN set (its reset value), a tracked row can sit at
T - 1 for a whole window, so any ACT can owe a mitigation, and a read can wait for one mitigation
per ACT ahead of it on its bank. The bound is derived again with the same assumptions, EN set, and
RH_THRESHOLD and RH_WINDOW at values that meet the sizing rule for the timing set (the reset values
do). No bank then reaches the overflow point, so an ACT owes at most one mitigation, and the ACT
that reopens a row after its mitigation owes none.

- Every ACT that steps 2 to 4 count on bank b, one per read, one per write of a batch and one per
  refresh, is charged one mitigation M = max(S, tRC) + tRFM. The urgent close waits only for tRAS,
  tRTP and tWR, so it can take the page before the column of the request that opened it, and that
  request then needs another ACT. We therefore charge the close as a whole service S. The RFM must
  also follow the ACT by tRC, which adds tRC - S where tRC is the larger, and the bank then takes no
  ACT for tRFM.
- Each RFM takes one row slot (4 CK) and one of the four activates of a tFAW window from the ACTs
  of the other banks in the wait, so every mitigation is also charged R = 4 + tFAW / 4 CK.
- Up to 16 mitigations, one per bank, can be owed when r enters its queue. RFMs are sent one at a
  time, so the RFM of bank b can wait behind them, and each is charged M + R.

A read then costs S + M + R, a write batch 32 x (S + M + R) + tRTW + WL + 2 + tWTR_L, and a refresh
S + tRFCpb + tRP + M + R. Under the default timing set S = 109, M = 109 + 230 = 339 and R = 4 + 6 =
10 CK:

============================================  ==========
Term                                          CK
============================================  ==========
136 reads x 458                               62,288
11 write batches x 14,698                     161,678
16 owed mitigations x 349                     5,584
50 refreshes x 708 (W = 264,950 CK, 48 + 2)   35,400
Steps 2 to 4                                  264,950
============================================  ==========

Steps 2 to 4 take 264,950 CK, which is 66,238 cycles. With 40 cycles before the queue, 4 for a
power-down exit and 48 after the pick, the bound with the protection on is 66,330 cycles
(184.3 us). Step 5 still holds, because a bank given an RFM takes nothing in the next pick and
tRFM keeps it busy far longer.

An RFM is also held back while the refresh debt is at POSTPONE_LIMIT (section Refresh). The debt
reaches the limit only when an urgent refresh waits longer than one interval I, and an urgent
refresh waits at most H = max(S, tRFCpb, tRFM) + tFAW + 16 CK, with S from step 1. Under the
default timing set H is 230 + 24 + 16 = 270 CK against I = 351 CK, so no RFM is held and the figures
of this section are unchanged. For a timing set with H > I the debt stays at the limit for at most
H - I CK of every interval, and the total of steps 2 to 4 gains (W/I + 1) x (H - I) CK, with W that
total and W/I rounded up.

With ECC on as well, the 144 reads and 19 write batches of section With ECC on give 65,952 and
279,262 CK. With the 16 owed mitigations (5,584 CK) and 74 refreshes (52,392 CK, W = 403,190 CK,
72 + 2), steps 2 to 4 take 403,190 CK, which is 100,798 cycles, and the bound is 100,891 cycles
(280.3 us).

Self-refresh entry charges every queued request a mitigation in the same way: 128 requests x 458 =
58,624 CK, turnarounds 168 CK, the 16 owed mitigations 5,584 CK, the final close 115 CK and 16
refreshes x 708 = 11,328 CK (W = 75,819 CK, 14 + 2). SRE is placed within 18,955 cycles of the
SR_REQ write plus a few pipeline cycles, and the harness checks 19,200 cycles with the protection
on. With ECC on the RMW writes add the same 84 cycles at most.

The harness checks every read against the bound that matches RH_CTRL.EN and ECC_CTRL.EN, and a test
that programs smaller values of T, W or the timing set checks against the formulas above evaluated
for them. The performance targets are measured with the protection on at its reset values. A count
never exceeds the ACTs that its bank has taken in the window, and a bank takes at most one ACT per
tRC (17 cycles), so no bank can owe a mitigation within the 22,000 cycles or so of a target run.
