Timing
======

The design is synthesized at full size for ASAP7 at the slow corner (RVT
cells, SS NLDM libraries) against ``syn/constraints.sdc``, which sets one
3.0 ns clock and port delays of 900 ps (maximum) on every data port. Arrays
over 4,096 bits are mapped onto the ASAP7 fakeram and fakeregfile macros by
the synthesis versions of the RAM wrappers in ``syn/ram/``. The rest is built
from standard cells.

``make synth`` synthesizes ``sb_top``. ``make synth-engines`` synthesizes each
engine alone, through the module that ``sb_top`` instances for it
(``sb_cache_qpc`` and so on, in ``rtl/top/``), which fixes the engine's
configuration and types. Before 724f4d1 the engines were synthesized through
wrapper tops that left the maintenance outputs unconnected, so the logic that
drives only those outputs was removed from the earlier engine rows. Each run takes its sources from one commit (HEAD by
default) and leaves its reports in ``build/synth/NAME/``, with a summary in
``summary.rpt``. The commands are listed in ``tools/``.

How to read the figures
-----------------------

Two slacks are given for every run.

* The netlist slack (WNS and TNS) times the netlist as synthesis writes it,
  with ideal clocks and wire loads by fan-out. In ``make synth`` and ``make
  synth-engine`` synthesis builds a buffer tree for every signal that reaches
  eight or more data pins of registers and macros, as layout will (tools/,
  Buffer trees in the netlist). The runs before cce24ad built none, so a net
  that drives the address pins of 32 macros was timed from one small gate and
  added over a nanosecond, and their netlist slack cannot be set against the
  later runs. The unit netlists for layout carry no trees.
* The estimate slack also counts the wires, clock tree, port buffers and the
  buffering of large nets, as synthesis expects layout to build them. This is
  the figure closest to what place and route will see.

A path that fails the netlist slack but passes the estimate is still worth a
look, because its margin rests on buffering that has not been done yet.

Figures at release
------------------

The RTL of release 1.0 is that of fea90f7. The commits after it change
documents, layout settings and tops, a unit testbench line, and in
560ad4c the payload RAM's write index, now computed once for the RAM and
its assertion with the same expression.

===================================  =======  ================================================================
Run                                  Commit   Result
===================================  =======  ================================================================
Whole design (``make synth``)        fea90f7  1,822,504 cells, 225,404 registers, 809,216 um2, 946 macros;
                                              estimate +5 ps; netlist -1,358 ps; 1,243 s, 10.5 GB
Whole design (``make synth``)        091b3b1  1,822,000 cells, 260,091 registers, 809,831 um2, 946 macros;
                                              estimate +84 ps; netlist -668 ps with buffer trees (RTL of
                                              1f308ab); 440 s
QPC engine (``make synth-engine``)   119cbfb  561,669 cells, 70,149 registers; estimate +75 ps; netlist
                                              -1,449 ps
QPC engine (``make synth-engine``)   1f308ab  540,006 cells, 76,327 registers; estimate +70 ps; netlist
                                              -374 ps with buffer trees (RTL before the S1 move)
CQC, MTT (``make synth-engine``)     724f4d1  estimate +31 ps and +77 ps; netlist -227 ps and -410 ps
SRQC, MPT (``make synth-engine``)    fb1517b  estimate +86 ps and +10 ps; netlist -312 ps and -478 ps
Layout per unit (``make pnr-unit``)  various  17 units pass, 1 misses (Place and route)
Gate-level test                      various  3 of 3 tests with each engine as a netlist (Gate-level test)
===================================  =======  ================================================================

The QPC engine's RTL at 119cbfb differs from the release in the shared
offer register of the outstanding manager, whose layout synthesis gave the
same netlist as before it, in the context adapter's feature switches, which
were constants, and in comments and assertions. The other engines were not
synthesized alone after their last row, and the whole design covers them.

The layout estimate of the whole design meets the clock with 5 ps to
spare, and its netlist misses on large macro nets that synthesis leaves
unbuffered. Its five worst pairs of start and end are all in QPC:

==========================================  =====================================  ==========  =====
Start                                       End                                    Slack       Depth
==========================================  =====================================  ==========  =====
tag pipeline ``s3_ctl_q``                   write queue, first RAM read address    -1,358 ps   33
pipe tail ``s5_ctl_q``                      response router bank, write enable     -1,166 ps   11
retry queue ``valid_q``                     response router bank, write address    -993 ps     22
tag pipeline ``s3_ctl_q``                   data bank address                      -866 ps     37
write queue ``valid_q``                     write queue, second RAM read address   -820 ps     27
==========================================  =====================================  ==========  =====

The payload RAM's write enable, at -884 ps in the engine at 4ccd266, is
no longer among the worst 1,000 end points (Payload RAM write enable).

Bank controls and the data-error decisions
------------------------------------------

At release the QPC tag unit did not close its layout (QPC tag, below), and
the whole-design netlist missed on the S3 control word into the data bank
address (-866 ps). Two structures were at fault. The bank read was decided
at S3 from the resolution (forwarded tags, victim, the write queue's probe,
lock records) and drove the address and enable pins of 18 macros per bank
across the die in the same cycle. The bank output then crossed the row
select, the SECDED decode and a reduction over the whole line into control
(the retry queue's keep, the scrubber's push) in the cycle it was read.
Both were redesigned, and the Architecture (Pipeline, RAMs) describes the
result. In short:

* Every data bank macro's address, chip enable and write enable comes from
  a register in the RAM wrapper, with no logic after it. Each macro column
  has its own copy of these registers and of the row select, kept apart in
  synthesis (``tools/``), so a copy drives one column's two macros and sits
  beside them.
* The banks to read are picked at S2 (``sb_bank_pick``) as a superset, from
  the tag word as S3 will see it, the way states and the lock records, and
  registered. The request at S3 is left out of the pick, so that its
  resolution never reaches a bank register. When it is in the same set,
  S2 reads every way it could leave dirty as well. S3 only names the bank
  whose output S4 takes.
* The write queue chooses the drains of the next cycle against the bank
  reads picked at S2 and registers them, and the scrubber reads one bank a
  pass through the same registers.
* The single- and double-bit flags of every granule are registered at the
  end of S4, and every decision that used their reduction (refetch, lock
  give-back, poisoned status, the corrected-line push, hit counts, error
  records, the scrubber's correction) is taken at S5.

``make synth-engine ENGINE=qpc`` at bb46980, the first commit with both
changes, gave 543,635 cells, 73,074 registers, 321,332 um2, 72
``fakeram7_256x256``, 8 ``fakeregfile_128x64``, 270 ``fakeregfile_32x46``
and 104 ``fakeregfile_64x64``, a netlist slack of -1,580 ps and an estimate
of +82 ps, in 310 s on a machine shared with other jobs. No bank register
or macro pin is among the 1,000 worst netlist endpoints. All of them are in
the response router, and the worst pairs start at the retry queue's
``late_slot_q``: the slot of a push from S5 reaches the router's bank
address through 52 cells (-1,580 ps), 1.6 ns of it one unbuffered net of a
five-input OR. This path came with the decisions at S5. The estimate's
worst path now runs from the release engine's ``w1_valid_q`` through the
install and the drain choice into a bank's chip-enable register
(+83 ps). The tag unit alone (``make pnr-synth UNIT=qpc_tag`` at fd0ac84)
is -114 ps before buffering, against -597 ps at release, with an estimate
of +35 ps.

``make synth`` at 26ca568, whose RTL is that of bb46980, gave 1,831,230
cells, 231,850 registers and 809,077 um2, with an estimate of +94 ps (+5 ps
at release) and a netlist slack of -1,520 ps, in 690 s on a machine shared
with two layouts and the CI run. Its worst netlist path is the QPC pipe
tail's ``s5_ctl_q`` into the write enable of a response router bank macro,
13 cells on one unbuffered net, as at release. The S3 control word no
longer reaches a data bank: the next pairs run from the write queue's ages
and stage registers and from ``s3_ctl_q`` into the queue's RAM read
addresses (-595 ps to -639 ps), and from the release engine's ``w1_pid_q``
and ``w1_valid_q`` through the install and the drain choice into the bank
chip-enable and row registers of QPC and MTT (-494 ps to -563 ps, 56 to
61 cells).

Way partitioning
----------------

Way partitioning adds a 64-to-1 select of the four-bit mask at S1, a
registered mask at S2 and S3, the held bits beside the way states, the
wait queue's per-PID ways and holds with their pick at a close, and two
victims from the same PLRU bits at S3. The mask reaches the S3 victim
path through one 2:1 select, because the dirty flag of both victims is
read before the select (Architecture, Way partitioning).

``make synth-engine ENGINE=qpc`` gave these figures on the way-partitioning
RTL. The three runs differ in the RTL only as their commits say, and the
spread of the netlist figures between them comes mostly from synthesis
itself, whose worst pairs move between the release engine, the write
queue's read address and the response router from run to run.

=======  ===============================================  ========  ========  ==============  =========
Commit   RTL                                              Cells     Estimate  Netlist slack   Run time
=======  ===============================================  ========  ========  ==============  =========
d962a3e  first integration, before the review fixes       565,846   +74 ps    -732.0 ps       196 s
ddedcf9  with the held way kept through a young way       566,014   +83 ps    -1,413.2 ps     144 s
d7acea1  the S2 and S3 mask registers without reset       563,990   +33 ps    -832.1 ps       152 s
=======  ===============================================  ========  ========  ==============  =========

At d7acea1 the estimate's worst path runs, as at bb46980, from the
release engine's ``w1_valid_q`` through the install and the drain choice
into a bank's word register (+33 ps). The netlist's worst pairs start at
the release engine's ``w1_pid_q`` (-832 ps into a bank's chip-enable
register, 61 cells) and at ``s3_ctl_q``, into the write queue's RAM read
addresses (-789 ps) and through the S3 outcome into the outstanding
manager's registers. Among those are now the wait queue's ``wake_pend_q``
(-692.8 ps, 51 cells) and ``hold_valid_q`` (-570.1 ps), beside the table's
``line_q`` and ``tail_q`` (-676.1 ps and -650.8 ps), so the S3 command that
parks or unparks a miss reaches the new hold registers through as many
cells as it reaches the table. The mask itself is not on any of the 20
worst pairs. The CSR block grew from 2,016 to 13,615 registers,
since the 320 counters and 64 masks are flops, and its layout estimate in
``make pnr-synth UNIT=csr`` came to +4 ps (+212 ps before), on the
port-to-port APB read path. Its layout passes with +488.4 ps at WC (below).

``make synth`` at d7acea1 gave 1,972,630 cells, 259,145 registers and
831,288.5 um2, an estimate of +62 ps and a netlist slack of -1,510.5 ps, in
919 s beside the CI run, a layout and the gate-level test. The worst netlist path is still
the QPC pipe tail's ``s5_ctl_q`` into a response router bank's write enable
(13 cells), and the next pairs are the write queue's ages, valids and
``s3_ctl_q`` into its RAM addresses (-567 ps to -621 ps) and the release
engines of CQC and MTT into their bank registers (-456 ps to -465 ps).

Mends of release 1.1
--------------------

``make synth-engine ENGINE=qpc`` gave these figures on the RTL before and
after the mends of release 1.1 (Design review, rows 53 to 56 and q4) and
with the write-back match flop (row 57), each without buffer trees
(``SYNTH_PIN_TREES=``) and with the trees of eight or more pins.

=======  ===========================================  ======  ========  ========  =============
Commit   RTL                                          Trees   Cells     Estimate  Netlist slack
=======  ===========================================  ======  ========  ========  =============
b2ef4f4  before the mends                             none    563,990   +33 ps    -832.1 ps
b2ef4f4  before the mends                             8 pins  566,101   +5 ps     -776.9 ps
c082c1d  the mends                                    none    569,566   +66 ps    -1,653.7 ps
c082c1d  the mends                                    8 pins  568,015   +36 ps    -653.1 ps
1f308ab  the mends and the write-back match flop      none    539,511   +71 ps    -3,881.9 ps
1f308ab  the mends and the write-back match flop      8 pins  540,006   +70 ps    -373.8 ps
=======  ===========================================  ======  ========  ========  =============

Without trees, the worst path at c082c1d runs from the retry queue's
``late_slot_q`` through the owner wait, the release engine's late answer,
the response router's accept and the release select into ``w1_pid_q``. Its
logic is that of b2ef4f4. Two nets on it drive 45 and 36 macro pins from
one small gate each (the router's release bank write enable, which is the
same function as the accept, and the payload RAM's read address), and they
take 819 ps and 1,298 ps. At the commits between (ea88ffd, d5fa921,
5b5f153, 1cb391e and 6814af3) the worst path moved among such nets, and the
netlist slack was -1,327.4, -1,586.0, -3,833.3, -1,391.9 and -1,434.7 ps.
The first of them changes only the scrubber. At 1f308ab the worst path
without trees ends at the release bank's write address. With trees the
worst paths at 1f308ab run from the release engine's ``w1_valid_q`` into a
data bank's chip-enable register (66 cells), and none of the 1,000 worst end
points is a macro pin of the response router or the payload RAM. The
write-back match flop took 28,000 cells out of the QPC engine.

Synthesis runs
--------------

The table lists every synthesis run in the order it was made, and the
sections after it follow the changes that the runs led to, so the last row
of each engine and of ``sb_top`` is the one that counts for the RTL it
names. The early rows were run with ``SYNTH_MEMORY_LIMIT=16384``, because at
the default of 4,096 bits the run stopped on the QPC response FIFOs. Since the
FIFOs and the data write queue moved to RAMs, both targets run at the default
(see the next section). The RTL changed between runs, so each row names its
own commit.

======  =======  =========  =========  ==========  ========  ===========  =========  ========
Run     Commit   Cells      Registers  Area (um2)  WNS (ps)  TNS (ps)     Estimate   Time (s)
======  =======  =========  =========  ==========  ========  ===========  =========  ========
sb_top  01d153d  1,152,987  243,781    566,535     -1,816    -2,739,592   +25 ps     286
QPC     41f9ffa  556,561    128,011    282,682     -1,800    -2,222,583   +83 ps     123
CQC     35884a6  168,491    37,259     51,023      -115      -7,433       +87 ps     37
SRQC    35884a6  162,205    35,862     49,971      -46       -576         +19 ps     34
MPT     35884a6  211,393    44,101     81,307      -456      -342,832     +60 ps     46
MTT     dbf805d  218,711    40,348     127,232     -661      -2,834,111   +34 ps     76
QPC     068c130  572,357    121,062    286,033     -1,801    -17,127,762  +76 ps     142
QPC     7fb32da  600,030    122,132    289,872     -1,824    -7,272,573   +93 ps     166
QPC     f7667f9  602,824    122,136    290,093     -1,872    -2,766,402   +135 ps    150
QPC     eb685fb  603,444    122,205    290,498     -1,793    -8,524,144   +51 ps     146
sb_top  eb685fb  1,351,154  239,542    599,139     -2,004    -5,401,948   +59 ps     363
MPT     42639f7  243,076    44,377     86,450      -85       -39,865      +6 ps      66
MPT     f9a2127  244,876    44,378     86,602      -52       -64          +18 ps     54
sb_top  83c4eca  1,354,497  239,547    599,223     -1,963    -13,012,887  +104 ps    362
QPC     9b22f7a  603,154    122,255    290,335     -2,016    -3,880,269   +35 ps     -
QPC     d7d9be2  656,130    130,703    297,218     -2,053    -4,463,605   +7 ps      244
QPC     6c4bbb5  655,976    130,703    297,192     -1,929    -1,427,375   +102 ps    289
QPC     4facbcf  759,051    133,223    334,041     -1,824    -2,634,567   +39 ps     374
QPC     a6b2baf  757,700    133,313    333,703     -1,808    -2,040,119   +104 ps    274
QPC     1bfee30  498,278    63,794     311,996     -2,623    -17,021,372  -101 ps    923
QPC     41067ab  498,706    63,956     311,972     -3,343    -21,620,513  +7 ps      661
sb_top  ac24625  1,666,216  221,977    775,491     -2,940    -14,502,046  -199 ps    1,613
QPC     ac24625  504,767    64,233     312,871     -3,939    -4,977,548   -18 ps     679
CQC     ac24625  179,814    25,761     66,362      -184      -16,172      +15 ps     157
SRQC    ac24625  163,062    22,825     63,404      -523      -16,588      +32 ps     146
MPT     ac24625  282,315    37,063     116,288     -702      -559,302     +18 ps     258
MTT     ac24625  497,222    61,787     210,673     -800      -884,664     +26 ps     655
QPC     889f9d2  505,810    64,291     312,072     -3,750    -23,817,224  -4 ps      809
MTT     889f9d2  493,792    55,340     209,847     -676      -848,225     +117 ps    845
sb_top  0fa0d09  1,649,263  215,757    772,453     -9,565    -18,911,506  +11 ps     2,052
QPC     0fa0d09  505,865    64,291     312,155     -2,351    -18,267,797  +1 ps      493
QPC     0a9ea8c  506,777    64,366     312,133     -1,834    -20,311,458  +10 ps     509
QPC     a1ec9ea  503,957    64,369     311,989     -2,073    -4,326,684   +11 ps     844
sb_top  a1ec9ea  1,657,217  216,177    773,296     -1,660    -14,932,443  +21 ps     1,607
QPC     cc8d88b  523,465    64,433     313,930     -1,841    -25,030,609  -9 ps      378
QPC     114e69d  518,772    64,433     313,671     -2,512    -19,210,471  +30 ps     432
QPC     b350b69  529,918    64,434     314,326     -1,416    -9,422,548   +37 ps     209
sb_top  36326b6  1,753,173  217,295    783,509     -3,658    -12,430,743  +43 ps     742
QPC     da7a825  549,536    67,982     321,781     -2,758    -56,697,076  -1,445 ps  291
QPC     2ffed1b  541,124    67,982     320,819     -2,031    -8,284,308   +70 ps     486
MTT     c79bab1  542,991    57,038     217,950     -442      -941,035     +72 ps     581
QPC     530eb42  553,566    70,041     322,796     -1,799    -4,689,315   +18 ps     175
QPC     e641a35  553,566    70,041     322,796     -1,799    -4,689,315   +18 ps     384
QPC     f62716d  553,445    70,063     322,998     -1,423    -9,607,532   +9 ps      675
QPC     4795a5a  557,868    70,063     323,067     -1,488    -3,526,547   +102 ps    2,949
QPC     e450eaa  559,665    70,063     323,466     -1,453    -10,497,840  +52 ps     279
QPC     5a778e4  560,251    70,076     323,478     -1,341    -2,787,839   +3 ps      717
QPC     91893ee  558,187    70,133     323,533     -1,762    -4,481,263   +19 ps     573
QPC     4ccd266  557,855    70,133     323,439     -1,419    -3,904,961   +20 ps     806
CQC     724f4d1  200,168    26,429     71,890      -227      -4,688       +31 ps     154
MTT     724f4d1  548,130    57,076     218,901     -410      -114,273     +77 ps     534
SRQC    fb1517b  169,231    23,469     67,208      -312      -116,057     +86 ps     197
MPT     fb1517b  319,333    37,820     123,018     -478      -457,719     +10 ps     320
QPC     fb1517b  559,947    70,080     323,475     -1,393    -4,762,518   +29 ps     587
sb_top  303053b  1,830,374  225,403    810,097     -1,694    -14,259,385  +56 ps     1,373
QPC     933d0a7  560,185    70,149     323,554     -1,570    -3,634,480   +29 ps     966
QPC     6b9ace2  560,243    70,149     323,594     -1,451    -1,438,619   +59 ps     977
QPC     119cbfb  561,669    70,149     323,748     -1,449    -3,764,738   +75 ps     657
sb_top  fea90f7  1,822,504  225,404    809,216     -1,358    -3,081,383   +5 ps      1,243
QPC     bb46980  543,635    73,074     321,332     -1,580    -14,964,599  +82 ps     310
sb_top  26ca568  1,831,230  231,850    809,077     -1,520    -1,708,269   +94 ps     690
======  =======  =========  =========  ==========  ========  ===========  =========  ========

The five rows from 724f4d1 and fb1517b are the netlists of the engine
gate-level test below, from ``make synth-engine`` through the engine
modules. Their RTL is the same at 724f4d1 and fb1517b. Four other jobs
shared the machine during those runs, so their times do not compare with
the rows above. The QPC rows at 933d0a7, 6b9ace2 and 119cbfb bracket the
two changes for the payload RAM's write enable (Payload RAM write enable,
below). The last row is ``make synth`` at fea90f7, whose RTL is that of
this release (Figures at release).

The sb_top rows were measured by ``make synth`` and the others by
``make synth-engines`` or ``make synth-engine ENGINE=qpc``, on two threads.
The QPC rows at 068c130 and 7fb32da are from after the write-back buffer
moved to a RAM and after the slot counts grew to 32 for QPC. A rerun at
fc78cbe, which has the same RTL as 7fb32da, gave the same figures. The last
two QPC rows are from after the retry queue registered its push and resolve
(f7667f9) and after the S3 bank read went ahead of the outcome (eb685fb). The R and B
registers of commit 2625105 sit in ``sb_axi_master``, which the engine runs
do not contain, so those runs still time ``r_valid_i`` as a port with 900 ps
of input delay and still list it first. The whole design peaked at 6.5 GB
at eb685fb.
The sb_top row at 83c4eca is the whole design after the R
and B registers, the registered retry queue and the replay change. Its worst
netlist paths are the QPC release engine's PID select to the line RAM read
address (-1,963 ps, depth 31) and the QPC S3 control word to the data bank
address and enable (-1,249 ps and -990 ps, depth 59). Both pass in the
estimate, which counts the buffering of their large nets.
The QPC row at 9b22f7a follows the change that lets a miss with no PID keep
its way and bind a PID later. Its estimate slack fell from +51 ps to +35 ps.
A new netlist path runs from ``s3_valid_q`` to the retry queue's entry
registers (-1,273 ps at a depth of 6 cells), which is the load of one
unbuffered enable net. The whole design was not synthesized again after it.
The QPC rows at d7d9be2 and 6c4bbb5 have the locks (``make synth-engine
ENGINE=qpc SYNTH_MEMORY_LIMIT=16384``). At d7d9be2 the lock walk's choices
(keep, take, the held answer) sat on the release engine's apply condition,
which the select stage waits for, and the estimate kept only 7 ps, with
paths from the release engine's entry register into the router's spill
queue at -1,576 ps. Commit 6c4bbb5 took them off that condition. The worst
netlist path is again the release engine's PID select to the line RAM read
address (-1,929 ps, depth 39), and the estimate meets the clock with 102 ps
to spare. The retry queue's owner flags add a short path from its write slot
register (-359 ps, depth 6), the load of one unbuffered enable net like the
one noted for 9b22f7a.
The QPC rows at 4facbcf and a6b2baf add SECDED and the scrubber (``make
synth-engine ENGINE=qpc SYNTH_MEMORY_LIMIT=16384``). The check bits widen the
tag RAM and the data banks, and each bank has 32 encoders on its input and
32 decoders on its output, so that the scrubber can check four ways at
once. The cell count is 103,075 above the 6c4bbb5 row. The ECC logic is the
largest change between the two commits, but the count was not split by
unit. At 4facbcf the estimate met the clock with 39 ps to spare. Two new
netlist paths came with ECC: the S3 control word through the outcome and the
tag encoders into the tag RAM's write data (-1,195 ps, depth 39), and the
bank decoders through the error count into the counter register (-832 ps,
depth 19). Commit a6b2baf encodes the new tag of a miss beside the fields
of the word as read, so the outcome only selects between encoded fields,
and registers the error flags before they are counted. Both paths left the
list, and the estimate has 104 ps to spare. The worst netlist path is now
``r_valid_i`` to the line RAM's read address (-1,808 ps, depth 25), which
is the port delay noted below, and the S3 control word to a bank's address
comes next (-752 ps, depth 53). None of the 1,000 worst endpoints is a
register of the tag check at S2 or of the data correction at S4. The
estimate's worst path runs from the S3 control word through the write
queue's drain choice and a granule encoder into a bank's write data, so
that encoder is the ECC logic closest to the clock. It can move in front
of the queue, which would then store the check bits, if the margin is
needed.
The rows at 1bfee30 and 41067ab come after the merge of the storage change
(response FIFOs and the QPC write queue in RAMs) and of the maintenance
engine, and were run while the machine was busy, which explains their
times. At 1bfee30 the estimate missed the clock by 101 ps, and its worst
path was ours: from a bank's output through the decoders and the scrubber's
choice of the way to write back into its count of corrected granules.
Commit 41067ab registers the scrubber's flags and counts them a cycle
later, and the estimate then meets the clock with 7 ps to spare. Its worst
path runs from the retry queue's tail into the response router's RAM
address. The closest ECC path is the scrubber's corrected line, from a
bank's output through the decoders and the way choice into its write
register, with 10 ps to spare. The worst netlist paths are outside ECC:
the retry queue's tail to the response router's RAM write enable
(-3,343 ps, depth 50) and ``r_valid_i`` to the line RAM address.
The two MPT rows, from ``make synth-engine ENGINE=mpt``, bracket the change
that lets a replay give way once to a new request (f9a2127). That change
puts the request checks on the front end's replay choice, and so on the
path from the tag pipeline to ``req_ready_o``. In the netlist that path went
from outside the list to -12 ps (from ``s1_ctl_q``, depth 30), while the
estimate, which passes on the same path in both runs, moved from +6 ps to
+18 ps. The difference is within what we see between runs, so the path
stays on the watch list. The other caches were not rerun.
Area includes the macros. The engines are timed with the top-level port
delays on their own ports, which is pessimistic for ports that sit between
registers inside ``sb_top`` (the AXI R channel, the table base).

Whole design with locks, translation, maintenance and ECC
---------------------------------------------------------

``make synth`` at ac24625 was the first run of the whole design since
519c57f. It has the locks, the translation unit and prefetcher, the
maintenance engine, ECC with the scrubber, and the isolation change. The
design has grown to 1.67 million cells and 221,977 registers, and the run
took 27 minutes on two threads while the machine was busy (load near 20).
The engines were run alone at the same commit with ``make synth-engines``.

The layout estimate missed the clock by 199 ps, on two causes. Both are
fixed in the RTL by commit 889f9d2.

===============================  ========  ==================================================
Cause                            Estimate  Example path
===============================  ========  ==================================================
S3 to a bank's write data        -199 ps   QPC ``s3_ctl_q`` to a data bank's ``wd_in``
S3 line to request ready         -110 ps   MTT ``s3_ctl_q`` (line bits) to ``mtt_req_ready_o``
S3 line to request ready         -84 ps    MPT ``s3_ctl_q`` (line bits) to ``mpt_req_ready_o``
===============================  ========  ==================================================

* S3 to a bank's write data. The write queue's drain choice waits for the
  S3 probe and for the bank that S3 reads, and the array's granule encoders
  came after that choice, so about 600 ps of XOR trees sat at the end of the
  path. The queue now computes the check bits of each of its two RAM outputs
  ahead of the choice and hands them to the array with the line. The queues
  of CQC, SRQC, MPT and MTT keep their lines in flops and still encode after
  the choice, where those engines have margin. In the QPC run at 889f9d2 the
  path has left the estimate's list, and its worst register path is now the
  release engine's ``w1_pid_q`` to the response router's read address
  register, with 29 ps to spare.
* S3 line to request ready. The write queue counts the distinct lines
  written in S1 to S5 that have no entry yet, and that count decides
  request ready in the same cycle. The S3 line bits reached the compares
  through two inverters of 243 and 225 loads, because the same bits feed the
  outstanding manager's CAM and the other S3 lookups. The count now reads
  its own copy of the S3 line, loaded from S2 only for writes. Since it does
  not load in every cycle, synthesis cannot join it with ``s3_ctl_q``.

With one engine alone, the QPC estimate also missed by 18 ps at ac24625 and
by 4 ps at 889f9d2, on the host address add from ``table_base_i`` to
``aw_addr_o`` and ``ar_addr_o``. That path runs between two ports that each
take 900 ps of port delay. Inside ``sb_top`` the table base comes from a
register and the path is not among the estimate's worst, so it was left as
it is.

The sb_top row at 0fa0d09 is ``make synth`` after both fixes. It has both fixes and the ECC branch (at da8145f, with the refetch
after a double-bit error) and the throughput branch (at 9209e7e) merged. It
does not have the formal branch's change to ``sb_mshr`` and
``sb_lock_table``, which reached the ECC branch later (880f1f2), because the
run takes half an hour. The estimate meets the clock with 11 ps to spare.
Its worst path is new and comes with the refetch: from a QPC bank's row
register through the data decoders at S4 into the retry queue's owner flags
(``own_q``). The paths to request ready, which missed at ac24625, now have
86 ps or more. The design has 215,757 registers and uses 881 macros (168
fakeram7_256x256, 47 fakeregfile_128x64, 573 fakeregfile_32x46 and 93
fakeregfile_64x64), the six more register files being the MTT response
RAMs. The run took 34 minutes on the busy machine.

The netlist slack is -9,565 ps, from the release engine's ``w1_pid_q`` to
the write address of the QPC response RAMs, at a depth of 41 over 130 end
points. At ac24625 the same start and end were not among the worst, and the
enable of those RAMs was the worst path (-2,940 ps, now -3,317 ps). It
passes the estimate. The path is traced, and cut, in the section on the
release path below.

Netlist paths worse than -1 ns
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist report lists the 1,000 worst end points. At ac24625 every one of
them is worse than -1 ns, so more such end points lie beyond the list. They
fall into four groups, all in QPC.

=================================  =========  =====  ==========  ==================================================
Group                              Netlist    Depth  End points  Start and end
=================================  =========  =====  ==========  ==================================================
Release to response RAM enable     -2,940 ps  47     90          retry queue ``valid_q`` or release ``w1_pid_q`` to
                                                                 the ``wen_in`` of the router's 45 macros
Release select to line RAM         -1,825 ps  31     192         the same start points to the line RAM's
                                                                 ``raddr_in``
Release to spill queue             -1,463 ps  44     395         the same start points to the router's
                                                                 ``spill_next_q``, ``spill_head_q`` and
                                                                 ``spill_count_q``
S3 to the outstanding manager      -1,479 ps  49-56  323         ``s3_ctl_q`` to ``fill_resp_q``, ``beat_q``,
                                                                 ``wake_pend_q``, ``ctl_q``, ``line_q``,
                                                                 ``cam_q`` and the other PID-indexed state
=================================  =========  =====  ==========  ==================================================

At 0fa0d09 the 1,000 worst end points all belong to the three release
groups, which now start at ``w1_pid_q`` and also reach the router's credit
counters and drain registers, and the S3 group is not among them. None of
the four is removed by a register or a copied driver, and all pass the
estimate.

* The first three groups are one loop. The router accepts a released
  response when its requester has room, the release engine applies the
  entry only once it is accepted (or the line RAM's write port is free),
  and the apply decides the RAM write, the spill push and the next PID that
  the select stage reads. The worst of them start at the retry queue's
  ``valid_q``. The netlist's cells carry no names, and from the RTL we take
  the way in to be the queue's owner flags (``own_wait``), which hold back a
  read-lock's answer. We first took the loop to need a registered release
  with a bypass of the response RAM. The trace below shows that it does not
  close on itself, and that two selects which waited for the accept made
  it long. The two macro groups end on nets of 45 and 32 macro pins that
  are unbuffered in the netlist. The estimate counts their buffering and
  passes.
* S3 to the outstanding manager is the resolution of the request at S3 (the
  CAM and tag compares, the victim and the command) writing the PID-indexed
  state. A copy of the S3 line for the CAM would take one large fan-out
  (about 300 ps) off these paths but leave them near -1.1 ns, so it was not
  done.

Release path to the response RAMs
---------------------------------

We traced this path with the QPC engine alone, which takes minutes where
the whole design takes half an hour. ``make synth-engine ENGINE=qpc`` gives
the same netlist at 0fa0d09 and at 5afcb1b, whose RTL differs only in
assertions and comments: -2,351 ps, with the estimate met by 1 ps. Its
worst end points are those of the whole design, ``w1_pid_q`` to the write
enable (-2,351 ps, depth 49) and write address (-2,246 ps, depth 50) of the
response RAMs, and to the line RAM's read address (-2,162 ps, depth 36).
A second run of the same sources kept ``sb_release`` and ``sb_rsp_router``
as blocks, so that the report names the ports a path crosses (tools/ has
the settings). Without optimisation across those borders its worst slack is
-3,086 ps, on the enable of the release bank. The path goes as follows.

===========================================  ============  =======================================
Step                                         Arrival (ps)  RTL
===========================================  ============  =======================================
Entry's requester                            951           ``ctl_i[w1_pid_q].requester``
Router's accept                              1,164         ``rel_room`` of that requester
Apply, then the close's head and tail        1,341         ``apply`` selects ``current_head``
Head line                                    1,823         ``head_line_i[current_head]``
Line compare behind own_hold (sb_cache)      2,070         ``s3_line == inst_line``
Close and the held read-lock answer          2,326         ``owner_hold``, ``lock_emit``
Release into the FIFO and the bank enable    2,550         ``rel_valid_o``, ``rel_take``
At the release bank's 45 macros              6,036         two unbuffered nets, 46 and 45 loads
===========================================  ============  =======================================

So the path is long but not a loop. The accept decides ``apply``, and
``apply`` chose which head and tail the close looked at. The close can send
the held read-lock answer, which is itself a release, and so the accept
came back into ``rel_valid_o``. The close fields only matter when an entry
is applied or in the hold cycle, and no entry waits in the apply stage
during a hold, so they can pick the entry by ``w1_valid_q`` instead, which
takes the accept off the table reads. The write address path is the S5
bank. The router wrote the S5 response at the slot after a release or drain
of the same requester in the same cycle, so the S5 bank's address and
enable waited for ``rel_take``.

Commit 0a9ea8c makes both changes. The release engine's close fields
(head, tail, line, way, dirty, fail and data) select on ``w1_valid_q``. The
S5 bank keeps its words in a ring per requester, and each FIFO slot records
the ring word it uses beside its bank, so the S5 write address and enable
come from registers and ``s5_valid``. The release bank's address follows the
requester alone, and only its enable waits for the release. No port, slot
order or response cycle changes.

===============================================  =========  =========  ========
Run                                              Commit     Netlist    Estimate
===============================================  =========  =========  ========
``make synth-engine ENGINE=qpc``                 ac24625    -3,939 ps  -18 ps
``make synth-engine ENGINE=qpc``                 0fa0d09    -2,351 ps  +1 ps
``make synth-engine ENGINE=qpc``, before merge   0a9ea8c    -1,834 ps  +10 ps
``make synth-engine ENGINE=qpc``                 a1ec9ea    -2,073 ps  +11 ps
``make synth``                                   0fa0d09    -9,565 ps  +11 ps
``make synth``                                   a1ec9ea    -1,660 ps  +21 ps
===============================================  =========  =========  ========

The run at ac24625 repeats the figures of the table above, and its worst
path has the same start and end, the write address (-3,939 ps, depth 45)
ahead of the enable (-3,270 ps). Alone, the engine's path got shorter from
ac24625 to 0fa0d09. The commits on the four files of this path in that
range are the refetch after a double-bit error (2f39ef4), the credit
change (6f1c1da), their merges and a reformat. The refetch added the
retry queue's late pushes to its owner flags, which reach ``owner_hold``
and ``late_go`` on this path, and the credit change touched the router's
credit counters. Neither changed the close or the S5 slot. We take the
worse whole-design figure at 0fa0d09 to sit in the unbuffered macro nets
rather than in the logic, because the delay of such a net depends on the
cell that synthesis picks to drive it (an INVx1 and an OR4x1 took 1.6 and
1.9 ns in our runs). That netlist was not kept, so we could not confirm
this.

The run at 0a9ea8c was made on the working tree before the commit
(``SYNTH_REV=``) and holds the same RTL. With both changes the response RAMs
left the 1,000 worst end points, which now reach down to -1,386 ps. The
run at a1ec9ea adds the poisoned-lock change on top. Its worst
path is the select stage's PID to the line RAM's read address (-2,073 ps,
depth 28), whose logic arrives by about 2.0 ns and whose last 2.8 ns are two
unbuffered nets of 38 and 32 macro pins. The release bank's enable comes
next (-872 ps, depth 42), from the S3 lookups through the close, and the
1,000 worst end points reach down to -569 ps. TNS went from -18.3 to -4.3
million ps and the estimate from +1 ps to +11 ps. The line RAM path is 239 ps
worse than at 0a9ea8c, where it started at the retry queue's ``late_q``.
We have not checked whether the merged change or the run itself moved it.

``make synth`` at a1ec9ea, the whole design with both changes and the
poisoned-lock change, has a netlist slack of -1,660 ps where 0fa0d09 had
-9,565 ps, and the estimate meets the clock with 21 ps to spare. The run
took 27 minutes on two threads on a busy machine. Its worst path is the
QPC release select to the line RAM's read address (-1,660 ps, depth 33).
It starts at the retry queue's ``push_q``, which by the RTL reaches
``apply`` through the owner flags (``own_wait``) and ``late_go``. The
release bank of the response RAMs is no longer among the 1,000 worst end
points, which reach down to -833 ps. The S5 bank's enable misses by
1,161 ps from ``s5_rsp_q`` at a depth of only 10, so nearly all of it is
the unbuffered net to the 45 macros. The other groups are the same release
select into the router's spill queue and credit counters
(-1,229 ps to -930 ps), S3 to the data bank address (-1,146 ps) and S3 to
the outstanding manager's PID-indexed state (-926 ps to -835 ps).

What remains on the release path is the select stage itself, which reads
the line RAM in the cycle that it picks the next PID, and the release
bank's enable, which still waits for the apply and the close. Registering
the requester and operation of the next entry at the select would take the
table read off the accept. We have not done it, because the chain proofs
would then need an invariant that ties those registers to the table.

Line RAM read and release RAM enable
------------------------------------

``make synth-engine ENGINE=qpc`` at cc8d88b misses the estimate by 9 ps and
has a netlist slack of -1,841 ps. The 1,000 worst end points reach down to
-1,070 ps and fall into these groups.

=====================================  =========  =====  ==================================================
Cause                                  Netlist    Depth  Example path
=====================================  =========  =====  ==================================================
Release select to line RAM             -1,841 ps  30     retry queue ``late_q`` to the line RAM read address
S3 tag and victim to data bank         -1,585 ps  61     ``s3_ctl_q`` to a data bank's address
Release requester to release RAM       -1,434 ps  20     retry queue ``late_q`` to the release RAM's write
                                                         address
S3 tag and victim to data bank         -1,290 ps  62     ``s3_ctl_q`` to a data bank's enable
Release close to release RAM enable    -1,165 ps  47     ``s3_ctl_q`` to the release RAM's write enable
S3 to the write queue                  -1,124 ps  42     ``s3_ctl_q`` to ``cand_valid_q``
S3 to the outstanding manager          -1,113 ps  50     ``s3_ctl_q`` to ``head_status_q``, ``beat_q`` and
                                                         ``fill_resp_q``
S3 tag and victim to data bank         -1,070 ps  60     ``s3_ctl_q`` to a data bank's write data
=====================================  =========  =====  ==================================================

In the line RAM path the logic arrives at 1,991 ps. It then crosses two
unbuffered nets in a row, the select's PID into the 36 payload RAM macros
(1,302 ps) and the line RAM's address into its 32 macros (1,499 ps), because
the line RAM's address was taken from the same select. In the S3 paths into
the outstanding manager the command's PID first drives the payload RAM's
write address (686 ps on 44 loads), and the decoders of the PID-indexed
registers hang behind that net. In the release RAM's enable the S3 line
compare behind ``own_hold`` reaches the close, the held read-lock answer and
so ``rel_valid_o``, and the enable arrives at 2.5 ns before its own 45-macro
net.

Three changes, none of which moves a cycle, take these paths apart.

* The release engine reads the line RAM only for a head that starts. Its
  read address is now the squashed head or the front of the ready queue,
  both from registers, and no longer the select's PID. A head that stalls
  in the apply stage is not read again. Its line is kept in the working
  register, which no chain needs while a head is in that stage (114e69d,
  b350b69).
* The line RAM and the payload RAM read in every cycle, so their enables
  are constants and the select's valid no longer drives 36 macros. The
  select's other decisions, the spill drain's ready among them, had been
  built behind that net (b350b69).
* The router writes the release RAM whenever the requester that the release
  engine names has room, which is its accept, and the release's valid only
  decides whether the slot is counted. With room, the word at the write
  pointer belongs to no counted slot (114e69d).

The run at 114e69d has the first and third changes with the line RAM's
address still switched to the stalled head's PID. Synthesis then built that
address, and the spill drain's ready, behind the payload RAM's enable net
(1,326 ps on 38 loads), and the netlist slack fell to -2,512 ps, although
the estimate rose to +30 ps. With the second change (b350b69) the netlist slack is
-1,416 ps and TNS -9.4 million ps against -25.0 million, and the estimate
meets the clock with 37 ps to spare. The line RAM, the release RAM's enable
and the outstanding manager's PID-indexed registers have left the 1,000
worst end points, which now reach down to -483 ps.

=====================================  =========  =====  ==================================================
Cause at b350b69                       Netlist    Depth  Example path
=====================================  =========  =====  ==================================================
Release requester to release RAM       -1,416 ps  23     retry queue ``late_slot_q`` to the release RAM's
                                                         write address
S3 tag and victim to data bank         -1,003 ps  68     ``s3_ctl_q`` to a data bank's address
S3 tag and victim to data bank         -792 ps    69     ``s3_ctl_q`` to a data bank's enable
S3 to the write queue                  -748 ps    37     ``s3_ctl_q`` to ``cand_index_q`` and ``cand_valid_q``
S3 command to payload RAM enable       -738 ps    29     write-back buffer ``state_q`` to the payload RAM's
                                                         write enable
S4 victim to retry queue               -525 ps    14     ``s4_victim_q`` to ``own_q`` and ``ctl_q``
S3 tag and victim to data bank         -511 ps    67     ``s3_ctl_q`` to a data bank's write data
Release select to its PID register     -502 ps    36     retry queue ``late_slot_q`` to ``w1_pid_q``
S2 to the write queue                  -501 ps    31     ``s2_ctl_q`` to the second queue RAM's write address
=====================================  =========  =====  ==================================================

Two of those left in our units are unbuffered macro nets in all but name,
and we expect layout to close them.

* Release requester to release RAM. The logic arrives at 1,301 ps, and the
  last 3,065 ps are two unbuffered nets in a row: address bit 4 drives the
  45 macros of the release RAM (846 ps), and synthesis derives bit 3 from
  it (2,219 ps on the other 45 pins). The address is the requester's word
  base plus its write pointer, so no register can stand in for it.
* Release select to its PID register. The logic arrives at 1,943 ps, and the
  register hangs on the payload RAM's read address net (1,279 ps, 36 macros
  and the register).

The payload RAM's write enable is not of that kind. Its logic arrives at
2,380 ps, nearly all of it the S3 resolution in the tag pipeline, before
1,308 ps of its 36-macro net. Registering the payload write would need a
forward of the registered word to a read of the same PID in the next cycle,
two 2,304-bit registers in QPC, and it was not done. The S3, S4 and S2
groups are in the tag pipeline, the write queue, the array and the retry
queue, and were not looked at here. End points between -483 ps and -300 ps
fall outside the report's 1,000 and were not examined.

The split of the outstanding manager into ``sb_mshr``, ``sb_mshr_table``,
``sb_mshr_fill`` and ``sb_mshr_wait`` (1268242) moves no logic and was not
synthesized on its own.

The offer register that the fetch issue and the wake offer now share
(``sb_mshr_offer``) changes no logic either. ``make pnr-synth UNIT=qpc_mshr``
at 933d0a7 and at de1d765 wrote the same netlist line for line, apart from
the names of the six registers that moved into the two offer instances
(117,346 cells, 16,423 registers and -262.2 ps of netlist slack in both).

``make synth`` at 36326b6, which has the same RTL as b350b69 apart from
assertions and comments, meets the estimate with 43 ps to spare (+21 ps at
a1ec9ea), and TNS went from -14.9 to -12.4 million ps. Its netlist slack is
-3,658 ps, worse than the -1,660 ps of a1ec9ea, on the release requester
into the QPC release RAM's write address. The logic of that path arrives at
1,253 ps. Its last 5,355 ps are the two macro nets described above, and
synthesis drove the second of them, 45 macro pins, with an AOI21x1 that
takes 4,524 ps alone. The next groups are the S5 response into the QPC S5
RAM's enable (-1,166 ps at a depth of 11, of which 3,510 ps are two
unbuffered nets of 46 and 45 pins), S3 into the QPC data banks and write
queue (-951 ps to -617 ps), the S3 command into the QPC payload RAM's enable
(-755 ps) and the QPC release select into its own PID register (-613 ps,
1,354 ps of it the payload RAM's address net). The 1,000 worst end points
reach down to -580 ps. The line RAM and the release RAM's enable are not
among them. The run took 742 s on two threads. A first run at 0b1541d,
with the same RTL, was stopped by the system at 6.6 GB of memory while
other jobs shared the machine.

Response FIFOs and write queue in RAMs
--------------------------------------

Each engine was synthesized alone with ``make synth-engine ENGINE=NAME``
before and after the response FIFOs, and the QPC data write queue, moved to
RAMs. The runs before are from commit b2af626. QPC could only be run there
with ``SYNTH_MEMORY_LIMIT=16384``, and at the default limit it stopped on
``g_fifo[0].storage_q`` of ``sb_rsp_router`` (8,240 bits). The runs after are
from commit 519c57f at the default limit of 4,096 bits, where no engine builds
an array over that size from flops. The largest array left in flops in QPC is
the write-back buffer's two-entry beat FIFO (1,026 bits).

======  =======  ============  ==========  ==========  ==========  ========  ========
Engine  Commit   Memory limit  Registers   Area (um2)  WNS (ps)    Estimate  Time (s)
======  =======  ============  ==========  ==========  ==========  ========  ========
QPC     b2af626  16,384        122,255     290,335     -2,016      +35 ps    211
QPC     b2af626  4,096         stopped     -           -           -         -
QPC     519c57f  4,096         48,451      265,198     -2,156      +11 ps    193
CQC     b2af626  4,096         36,821      53,057      -140        +49 ps    111
CQC     519c57f  4,096         21,365      47,842      -236        +25 ps    54
SRQC    b2af626  4,096         35,424      51,883      -153        +15 ps    154
SRQC    519c57f  4,096         19,965      46,823      -154        +37 ps    49
MPT     b2af626  4,096         44,427      86,659      -565        +22 ps    160
MPT     519c57f  4,096         29,462      81,763      -80         +34 ps    90
MTT     b2af626  4,096         42,130      144,268     -333        +36 ps    150
MTT     519c57f  4,096         46,653      146,798     -571        +87 ps    142
======  =======  ============  ==========  ==========  ==========  ========  ========

The WNS column is the netlist slack and the Estimate column the layout
estimate, as described above. In QPC the registers fell by 73,804 and the
area by 25,137 um2, although the engine now has 225 more fakeregfile_32x46
macros (321 against 96). CQC, SRQC and MPT lose about 15,000 registers each
and gain 36 macros each. MTT gains 4,523 registers. Its responses are only 76
bits wide, so its three response RAMs (32 x 76 bits each) are small enough to
stay in flops, and together with the output registers they hold more bits
than its nine flop FIFOs did (2,736). MTT's worst netlist path is the S3
control word to the data bank address, as before, now at a depth of 52.

From commit 04960d5 the synthesis version of ``sb_ram_1r1w`` puts every array
of 32 words or more on the register files, even below the flop limit,
because one fakeregfile_32x46 holds 1,472 bits in the area of about 280
flops. The MTT response RAMs are the only arrays this moves. Each now takes
two fakeregfile_32x46, so the 7,296 bits of the three RAMs and their 228
read registers leave the flops. ``make synth-engine ENGINE=mtt`` at 889f9d2
gave 55,340 registers and 209,847 um2, against 61,787 registers and
210,673 um2 at ac24625. That run also carries the ECC branch's changes
merged at 8cdb17d, so the difference is not only the RAMs.

The worst netlist paths of QPC at 519c57f are these. The QPC run at 54dd9b4,
before the write queue of the smaller engines went back to flops, gave the
same figures.

=================================  =========  =====  ==========================================================
Cause                              Netlist    Depth  Example path
=================================  =========  =====  ==========================================================
Release to response RAM enable     -2,156 ps  21     release ``w1_pid_q`` to the write enable of the release RAM
Release select to line RAM         -2,089 ps  38     release ``w1_pid_q`` to the line RAM read address
Release to response RAM address    -1,736 ps  25     release ``w1_pid_q`` to the response RAM write address
S3 to retry queue entry            -1,240 ps  6      ``s3_valid_q`` to the retry queue's entry registers
=================================  =========  =====  ==========================================================

The first and third are new. A released response that its client's FIFO
accepts is written into the release RAM in the same cycle, so the release
engine's accept handshake now ends on the enable and address pins of 45
macros, where it used to end on flop enables. The S5 RAM's address depends on
it too, because the S5 response takes the slot after a release of the same
cycle. Both nets are unbuffered in the netlist and both pass in the estimate.
Three intermediate QPC runs showed what the change first cost. At ee12518
the write queue's drain candidates hung off the S3 probe (-2,044 ps to the
candidate registers). At c7e1430 an install went into the queue's RAM in its
own cycle (-3,644 ps from ``r_valid_i`` to the RAM write address). At 3670721
the response RAMs' read arbitration drove the RAM address directly (-4,008 ps
from ``arrive_q``). The queue now stages installs through a register and
keeps the S3 compares off its RAM address, and commit f236f20 moved the
response RAMs' pick a cycle ahead into registers.

The whole design was run the same way with ``make synth``, before at b2af626
with ``SYNTH_MEMORY_LIMIT=16384`` and after at 519c57f at the default limit.

======  =======  ============  ==========  ==========  ==========  ========  ========
Run     Commit   Memory limit  Registers   Area (um2)  WNS (ps)    Estimate  Time (s)
======  =======  ============  ==========  ==========  ==========  ========  ========
sb_top  b2af626  16,384        239,792     599,328     -1,975      +87 ps    610
sb_top  519c57f  4,096         168,083     586,424     -1,836      +9 ps     536
======  =======  ============  ==========  ==========  ==========  ========  ========

The whole design loses fewer registers than the sum over the engines,
because inside ``sb_top`` the responses of the internal requesters that have
no consumer yet are removed as unused logic in both runs. Its worst netlist
path is the QPC release engine's accept to the response RAM enable
(-1,836 ps), ahead of the release select to the line RAM (-1,803 ps). The
estimate passes with 9 ps to spare on the path from the MPT S3 control word
to ``mpt_req_ready_o``, which does not pass through the response router or
the write queue. Before the change the estimate had 87 ps to spare, on an
MTT path from S3 to the PID pool. The largest array left in flops is an MTT
response RAM (32 x 76 = 2,432 bits). The design now uses 825 macros, 333 more
fakeregfile_32x46 than before.

An earlier run of ``make synth`` at commit 055c370 missed the estimate by
244 ps, on a path from the MTT S3 control word to the PID pool's candidate
register through a 99-cell search. Commit ed109a9 replaced that search with
first-one trees, and the path has left the list.

Retry and write queue sizing
----------------------------

The three rows after a1ec9ea follow the growth of the retry queue to 40
slots (48 in MTT) and of the write queue to 24 entries in every cache, with
``make synth-engine ENGINE=qpc`` and ``ENGINE=mtt``. The row at 2ffed1b was
run on the working tree with ``SYNTH_REV=`` (empty) and has the RTL of
2ffed1b. A run at 9ca3a81, which has the same RTL, gave the same figures in
310 s. At da7a825 the QPC estimate missed by 1,445 ps on a path from the
scrubber's S5 push, through the S3 bank-read flags, into the write queue's
drain choice and on to the data bank address (depth 116). The drain then
walked both RAMs' candidates over all 24 entries, one after the other, each
step waiting for the last to claim its bank. Commit 2ffed1b picks each
candidate's key by its registered index and compares the two candidates
with each other, and the estimate passes with 70 ps to spare. Its worst
netlist path is the S3 control word to the data bank address (-2,031 ps).
The QPC run at da7a825 also missed the estimate by 1,414 ps on the port
path from the write-back buffer's AW queue to ``aw_addr_o``, which the run
at 2ffed1b does not list. We did not find out why it came and went.

The retry queue's control words are the largest array left in flops (40 x
54 = 2,160 bits in QPC, 48 x 54 = 2,592 in MTT). The QPC engine has 3,613
registers more than at a1ec9ea, about 9,800 um2 more area and 374 macros
(72 fakeram7_256x256, 8 fakeregfile_128x64, 270 fakeregfile_32x46 and 104
fakeregfile_64x64). MTT meets the estimate with 72 ps to spare, and its
worst netlist path is the S3 control word to the data bank address
(-442 ps).

The row at 530eb42 is the QPC engine with the three changes together: the
retry and write queue sizing, the outstanding manager split with its line
RAM and release RAM changes, and the lock-record match of the tag pipeline.
It meets the estimate by 18 ps, and its netlist before buffering misses by
1,799 ps. The worst netlist paths are in the write queue's drain choice:
from its stage valid into the registered candidate index (-1,799 ps, depth
46) and into the second RAM's read address (-1,511 ps), and from the
scrubber's stage into the same index (-1,112 ps, depth 40). These are logic
depth, not macro nets, so they belong to the RTL fixes still open. Next come
the S5 control word into the response router's bank write enable
(-1,097 ps) and the retry queue head into the payload RAM's write enable
(-1,053 ps).

Write queue drain choice
------------------------

Each of the write queue's two RAMs reads one drain candidate a cycle, the
oldest entry it holds, skipping the entry it read last, and the second RAM
also skips the bank of the first RAM's choice. At 530eb42 the second choice
waited for the first, so the path from the install stage's valid through
both choices and the entry encoder into ``cand_index_q`` was 46 cells deep.
Three changes in ``sb_dwq`` take it apart. None of them moves a cycle or
changes a rule of the Architecture (RAMs, Data write queue).

* The second RAM makes its choice once for each bank that the first RAM may
  pick and once for no pick, and the first RAM's choice only selects among
  them. Both RAMs also find the oldest of their preferred entries and the
  oldest of all their entries side by side, so the cycle before an idle S3
  and an empty preferred set only select (f62716d).
* A candidate's set and way are registered with its index. The key of a
  queued entry stays until the entry drains, and a candidate rewritten in
  between does not drain, so the registered key can stand in for the
  entry's own. The drain compares the S3 probe with it and picks the bank
  read flag by it, without a 24-way select in front. Both candidates share
  one drain condition, and the second adds only the check that the first
  does not take the same bank (f62716d).
* The S3 probe is matched against all four ways of the set, and the S3 way,
  which comes late from the tag compare and the victim, only selects the
  hit, the entry and its RAM. The free entries for the S5 write and an
  install are found from the valid flags alone, so the S5 valid only
  selects, and the RAM write address no longer waits for it (4795a5a).

A new assertion checks in simulation that a live candidate's registered key
equals the key of its entry.

The QPC rows at e641a35, f62716d and 4795a5a measure this with ``make
synth-engine ENGINE=qpc`` on two threads while the machine was busy, which
explains their times. The RTL of e641a35 is that of 530eb42, and the run
gave the same figures. At f62716d, with the first two changes, the netlist
slack is -1,423 ps and the estimate keeps 9 ps. Its worst path starts at the
scrubber's stage and runs through the S3 tag compare and the queue's probe
into ``cand_index_q`` (depth 38). Behind it, a path from the S3 flight
lines through the queue's room count, the scrubber's S5 write and the old
allocation loop reached the first RAM's write address (-1,318 ps, depth
42), which the third change removed.

At 4795a5a the netlist slack is -1,488 ps, TNS is -3.5 million ps against
-4.7 million at 530eb42, and the estimate meets the clock with 102 ps to
spare. The install stage's valid into ``cand_index_q`` is still listed
first, but at a depth of 33 against 46, and the scrubber's path is 29 deep
against 40. In both the logic arrives at about 2,570 ps, inside the clock,
and the last 1,581 ps are one unbuffered net, the read address of the RAM's
45 macros, on which the candidate register hangs. Keeping the registered
candidate one-hot, taken from the choice ahead of its encoder, would take
the register off that net. Commit 91893ee makes that change (see the next
section).

The S3 groups into the other units were not changed. At 4795a5a the S3
control word reaches a data bank's address at -731 ps (depth 43), and the
retry queue's head reaches the payload RAM's write enable at -911 ps
(depth 35, -1,053 ps at 530eb42). The S3 valid into the retry queue's entry
registers is not among the 1,000 worst end points of either run.

The whole design has not been synthesized since these changes. A run of
``make synth`` at 4795a5a was stopped after about 40 minutes, before it
gave a result.

S3 record set and the write queue's read address
------------------------------------------------

``make synth-engine ENGINE=qpc`` at e450eaa, whose RTL is that of 4795a5a
with later changes to 21 of its files, gave -1,453 ps and an estimate of
+52 ps. Most of its worst paths start at the scrubber's
``stage_q[2]``, its S3 flag, and take 578 ps through a buffer of 37 loads
and a gate of 18 before the logic proper. By the RTL the flag chooses the
set of the lock record compares at S3 (``rec_set`` in ``sb_tag_pipe``), and
the paths then run through the record match, the tag match, the way and
the outcome into the write queue's read address, the outstanding manager's
PID-indexed registers, the payload RAM's write enable and the data bank
addresses. The netlist's cells carry no names, so the gate of 18 loads is
taken to be that select from its place in the path and was not traced.

Three commits change this, and none of them moves a cycle.

* The record set is registered at S2 (5a778e4). A scrub keeps its set from
  S1 to S5, so the register takes the scrubber's set when its S2 flag is
  up and the S2 set otherwise, and an assertion checks it against the
  select it replaces.
* The write queue keeps each RAM's candidate as a one-hot register, taken
  from the picks ahead of their encoders, so that no register hangs on the
  read address. The stage register of an install is kept one-hot too, the
  second RAM's picks are encoded before the first RAM's bank selects among
  them, and the read address is worked out for each way that the S3 probe
  may name, so that the S3 way only selects. Both RAMs read in every cycle,
  which takes the probe off their enables (91893ee).
* Each bank takes the first RAM's set, line and check bits whenever that
  candidate may drain (live, not rewritten and not probed), and the second
  RAM's otherwise. The S3 bank reads then only decide the bank's enable.
  The drain rule itself is unchanged, and an assertion checks that a
  drained bank gets the set of the entry that drains (4ccd266). Commit
  91893ee had gone further and kept the second RAM's candidate from a bank
  whenever the first RAM's could drain there, even when S3 probed it, which
  picks the bank's inputs from registers alone. That changed which lines
  drain in ``test_write_queue_idle_candidate`` (57 idle-S3 candidates
  checked against 26 before), so we went back to the exact rule.

==================================  ===================  ===================  =======================================
End point group                     e450eaa              4ccd266              Example path at 4ccd266
==================================  ===================  ===================  =======================================
Write queue, first RAM's address    -1,165 ps (2,465)    -700 ps (2,038)      ``s3_ctl_q`` to ``raddr_in``
Write queue, second RAM's address   -1,142 ps (2,511)    -1,419 ps (2,035)    ``valid_q`` to ``raddr_in``
Write queue candidate register      -1,453 ps (2,465)    not listed           removed from the address net
S3 to data bank address             -899 ps (3,200)      -878 ps (3,133)      lock ``held_q`` to ``addr_in``
S3 command to payload RAM enable    -903 ps (2,487)      -884 ps (2,525)      retry queue ``head_q`` to ``wen_in``
S3 to the outstanding manager       -986 ps              not listed           at e450eaa scrubber to ``tail_q``
==================================  ===================  ===================  =======================================

The figure in parentheses is the arrival in ps at the input of the last
cell, which drives the pins of the macros. The 1,000 worst end points reach
down to -848 ps at e450eaa and to -687 ps at 4ccd266, and "not listed"
means better than that. The S3 valid into the retry queue's entry registers
is not listed in either run. At 5a778e4, whose list reached down to
-485 ps, the retry queue's entries were listed from ``s4_victim_q``
(-563 ps), which is the S4 victim group of b350b69.

The write queue's address logic now arrives about 450 ps earlier, but the
netlist slack of its address follows the cell that synthesis picks to
drive the 45 macros. An AO32x1 took 1,650 ps at e450eaa and an AOI211x1
took 2,334 ps at 4ccd266, each on a load of about 245 fF, so the second
RAM's address is 277 ps worse in the netlist although its logic is 476 ps
shorter. Layout buffers that net, and neither address is among the 16
paths that the estimate lists.

The data bank address and the payload RAM's enable are misses. Their logic
still arrives after 3.1 ns and 2.5 ns. The bank address waits for the S3
way and the queue probe, which decide whether S3 reads the bank. At
5a778e4, before the write queue changes, it was at -554 ps, and we have
not found what moved it back to -878 ps. The payload enable now starts at
the retry queue's head, whose bind reads its control word by slot and is
chosen against the S3 command. Moving the queue probe to S2 and
registering the bind's write flag in the retry queue are the next steps
for these two, and neither is done.

The estimate kept 52 ps at e450eaa and 3 ps, 19 ps and 20 ps after the
three commits. Its worst paths were the S3 control word into the response
router's read address register (5a778e4 and 91893ee) and the scrubber's
push into ``req_ready_o`` (4ccd266), a port path with 900 ps of output
delay. Neither runs through the changed logic as far as we can tell from
the RTL, and we have not found why the estimate fell. The router path was
at +72 ps at e450eaa and is at +30 ps at 4ccd266. TNS went from -10.5 to
-3.9 million ps. The runs took 279 s to 806 s of wall time on two threads,
while the machine ran a load of about 20 from other jobs. Their CPU time
was not recorded.

At 4ccd266 the top-level parts A and D (``make -C dv/tests suite-a`` and
``suite-d``) pass 78 of 78 and 30 of 30 tests, as at e450eaa, and every
figure they write (hit latency, chain bounds, refused cycles) is the same
as at e450eaa. With ``SIM_ONLY``, part B's ``test_lock_design``,
``test_ecc_tags``, ``test_tag_lock_errors``, ``test_s4_races`` and
``test_ecc_design`` pass 29 of 29 and part C's ``test_ecc`` and
``test_scrub_busy`` 31 of 31, and ``test_random`` passes in parts B, C
and E (12, 1 and 1 tests). These were not rerun at e450eaa. The other
modules of part B (``test_counters``, ``test_xlate``,
``test_coverage_gaps``, ``test_prefetch``, ``test_formal_cases``,
``test_checkers``, ``test_isolation``), the X-start run and the unit
suites were not run, and no unit testbench contains a changed module.

Payload RAM write enable
------------------------

``make synth-engine ENGINE=qpc`` at 933d0a7 gave a netlist slack of
-1,570 ps and an estimate of +29 ps. The payload RAM's write enable was at
-1,178 ps, on a path of depth 33 from the retry queue's ``head_q`` that
arrives at 2,770 ps at the input of the last cell, before 1,359 ps of the
36-macro enable net. By the RTL, the head pointer starts the round-robin
pick of side entries, the head's bind waited for that pick to find no side
read, the bind's slot was chosen by the bind's own valid, and the enable
took the write flag of the word at that slot against the S3 command.

Two commits change this, and neither moves a cycle.

* A claimed head is never stuck, so beside it only an owner entry can
  start a side read. The head's bind now tests the owner entries directly
  instead of the pick, and the bind's slot is chosen by the side select
  register, so its control word is read by registers alone (6b9ace2). An
  assertion checks each against the select it replaces.
* S3 and the bind both take the pool's next PID. The payload RAM is now
  written at that PID whenever a PID is free and the request at S3 or the
  offered bind is a write, without waiting for S3 to resolve (119cbfb). A
  write that no command takes lands on a free PID, or on a read that takes
  the PID in that cycle, and the release engine merges the payload only
  for write entries, so neither word is ever read. The write data is still
  chosen by the S3 command, and its pins drive one macro each. Two new
  assertions in ``sb_mshr`` check that every new write entry is written at
  its own PID and that any other write lands on a PID that is not busy or
  is the one being taken. The RAM now also writes its 36 macros for every
  write at S3 that takes no PID while one is free (a hit, a push to the
  retry queue, a woken head, an early answer), which costs power that we
  have not estimated.

========================  ===================  ===================  ===================
Figure                    933d0a7              6b9ace2              119cbfb
========================  ===================  ===================  ===================
Payload RAM write enable  -1,178 ps (2,770)    -729 ps (2,366)      +219 ps (1,473)
Start of that path        retry ``head_q``     ``s3_ctl_q``         router ``held_q``
Netlist WNS               -1,570 ps            -1,451 ps            -1,449 ps
Netlist TNS               -3.63 million ps     -1.44 million ps     -3.76 million ps
Estimate                  +29 ps               +59 ps               +75 ps
Cells                     560,185              560,243              561,669
Registers                 70,149               70,149               70,149
1,000th end point         -725 ps              -694 ps              -490 ps
Run time, CPU time        966 s, 532 s         977 s, 520 s         657 s, 502 s
========================  ===================  ===================  ===================

The figure in parentheses is again the arrival in ps at the input of the
last cell. The first change only moved the worst path back to the S3
command, whose resolution reaches the enable after 2.4 ns, as at b350b69.
The second takes the resolution off the enable and off the write address,
which is now the pool's registered PID.

At 119cbfb the enable is no longer among the 1,000 worst end points. A
second run of that commit with ``SYNTH_THROUGH`` naming the enable and
write address pins of one macro gave the same WNS, TNS and cell count
(1,241 s, 536 s of CPU), and the enable's figures in the last column come
from it. The enable's worst path
starts at the response router's ``held_q``, which by the RTL reaches the
passing bind through the clients' room, and arrives at 1,473 ps before
1,258 ps of its net. We did not trace it further. The write address meets
with 1,508 ps to spare, as the pool's ``candidate_q`` behind one inverter of
40 loads.

The worst end points are now the write queue's second RAM address from
its ``valid_q`` (-1,449 ps), the S5 response into the response RAMs'
enable (-1,179 ps) and S3 into the data bank address (-786 ps). TNS fell
at 6b9ace2 and rose again at 119cbfb to about the level of 933d0a7. We have
not looked at which end points carry it. The runs took 657 s to 977 s of
wall time on two threads while the machine ran a load of about 25 from
other jobs, and each peaked at about 3.7 GB.

At 119cbfb the top-level parts A and D (``make -C dv/tests suite-a`` and
``suite-d``) pass 78 of 78 and 30 of 30 tests, and every figure they write
passes its target (every hit at t+5, no chain response past f+n+3, no
refused cycle). We did not compare the figures one by one with a run at
933d0a7. ``test_isolation``, whose test binds a claimed write miss past a stuck
head, passes alone in part B. The unit suites of the outstanding manager (QPC
and MTT, 12 tests each) and of the retry queue (4 tests) pass, and so do
the seven tasks of ``make formal`` and the proof of the one mutant row on
the retry queue (M064). Both harnesses write the payload for the new write
entries alone, so neither checks the early write. Part A at 6b9ace2 alone
was stopped after 32 of its tests had passed, to free the machine. The
X-start run (``suite-x``) and ``make lint`` pass at a9ee6cd, whose RTL is
that of 119cbfb, and the known issue ``test_qpc_one_bank_writes`` fails as
listed, with 692 refused cycles. Parts B, C and E apart from ``test_isolation`` and the
other mutant rows were not run.

Macros
------

At 519c57f the whole design uses 825 macros: 128 fakeram7_256x256, 37
fakeregfile_128x64, 567 fakeregfile_32x46 and 93 fakeregfile_64x64.

=======================  ==========  =====================================================
Array                    Size        Tiling (rows x columns, per instance)
=======================  ==========  =====================================================
Data bank, QPC           512 x 2048  2 x 8 fakeram7_256x256, 4 banks
Data bank, CQC           256 x 512   1 x 2 fakeram7_256x256, 4 banks
Data bank, SRQC          128 x 512   1 x 2 fakeram7_256x256, 4 banks, half the rows unused
Data bank, MPT           512 x 512   2 x 2 fakeram7_256x256, 4 banks
Data bank, MTT           1024 x 512  4 x 2 fakeram7_256x256, 4 banks
Tag RAM, QPC, MPT        512 x 60    4 x 1 fakeregfile_128x64
Tag RAM, CQC             256 x 64    2 x 1 fakeregfile_128x64
Tag RAM, SRQC            128 x 68    1 x 2 fakeregfile_128x64
Tag RAM, MTT             1024 x 44   8 x 1 fakeregfile_128x64
Line RAM, QPC            64 x 512    1 x 8 fakeregfile_64x64, 4 beat banks
Line RAM, CQC, SRQC      32 x 512    1 x 12 fakeregfile_32x46
Line RAM, MPT            64 x 512    1 x 8 fakeregfile_64x64
Line RAM, MTT            128 x 512   1 x 8 fakeregfile_128x64
MSHR payload, QPC        64 x 2304   1 x 36 fakeregfile_64x64
MSHR payload, CQC, SRQC  32 x 576    1 x 13 fakeregfile_32x46
MSHR payload, MPT        64 x 576    1 x 9 fakeregfile_64x64
MSHR payload, MTT        128 x 576   1 x 9 fakeregfile_128x64
Retry payload, QPC       64 x 2304   1 x 36 fakeregfile_64x64, 40 of 64 words used
Retry payload, others    64 x 576    1 x 9 fakeregfile_64x64, 40 of 64 words used (48 in MTT)
Response RAMs, QPC       32 x 2060   1 x 45 fakeregfile_32x46, 3 RAMs
Response RAMs, CQC-MPT   32 x 524    1 x 12 fakeregfile_32x46, 3 RAMs (CQC, SRQC, MPT)
Response RAMs, MTT       32 x 76     1 x 2 fakeregfile_32x46, 3 RAMs (flops before 04960d5)
Write queue, QPC         32 x 2048   1 x 45 fakeregfile_32x46, 2 RAMs, 24 of 32 words used
Write queue, others      32 x 512    1 x 12 fakeregfile_32x46, 2 RAMs, 24 of 32 words used
=======================  ==========  =====================================================

The single-port banks go on fakeram, which has no write mask. That is fine
because the wrapper only writes whole words. Every one-read one-write array
goes on the register files, the only macros with two ports, with the bit mask
tied high. The register file models do not say what a read of the word
written at the same edge returns, while the simulation model returns the old
word. Also, a macro's output after a cycle without a read is not held as the
simulation model holds it. No caller should depend on either.

Failing paths by cause
----------------------

Slacks are from ``make synth`` at 01d153d. Depth counts the cells between the
launching register (or port) and the end point, buffers included. The netlist
report lists the 1,000 worst end points, down to -528 ps. A cause that is not
among them shows "over -528". The Alone column gives the worst netlist slack
of the same cause in ps with one engine synthesized alone (``make
synth-engines``), and is empty where no engine run listed it. Depth and the
example are from the sb_top run where it lists the cause, else from the
engine run or the estimate.

=================================  =========  ============  =====  ========  ===================================================
Cause                              Netlist    Alone         Depth  Estimate  Example path
=================================  =========  ============  =====  ========  ===================================================
AXI R input to line RAM            -1,816 ps  -1,800 (QPC)  26     passes    m_axi_rid to QPC line RAM read address
AXI R input to data bank           -843 ps    -711 (QPC)    40     passes    m_axi_rid to QPC data bank ce_in and addr_in
AXI R input to release start       -681 ps    -512 (QPC)    24     passes    m_axi_rid to QPC release w1_valid_q and w1_pid_q
AXI R input to PID pool            over -528  -456 (MPT)    41     passes    r_valid_i to MPT pid_pool count_q
S3 resolution to retry queue       -1,431 ps  -128 (MPT)    36     passes    QPC s3_ctl_q to retry_queue head_ready_q and head_q
S3 resolution to retry payload     -885 ps                  33     passes    QPC s3_ctl_q to the retry payload read address
Release close to data bank enable  over -528  -661 (MTT)    50     +25 ps    MPT release w1_pid_q to data bank ce_in
Release close to PID pool          over -528                47     +28 ps    MTT release w1_pid_q to pid_pool count_q
S3 resolution to request ready     over -528                29     +42 ps    MPT s3_ctl_q to mpt_req_ready_o
Host address add                                            23     +67 ps    table_base_i to ar_addr_o, engine alone only
=================================  =========  ============  =====  ========  ===================================================

What each cause is:

* AXI R input to line RAM. The R channel crosses the AXI master's ID decode
  with no register, and the last beat of a fill starts the release engine,
  which reads the line RAM in the same cycle. The port delay already takes
  900 ps, and two unbuffered nets on the read address (38 and 32 loads) add
  2.8 ns of the 4.8 ns arrival, so the path passes once the estimate's
  buffering is counted. A register on R ahead of the ID decode would take
  this whole group off the list.
* AXI R input to data bank, release start and PID pool. The same beat also
  decides the install into the data bank, loads the release engine's first
  stage and, in the engines alone, reaches the PID pool's free count.
* S3 resolution to retry queue. A miss that finds no victim is parked at S3,
  and the retry queue's push, its 16-entry line compare and the head replay
  choice all hang off the S3 control word in one cycle.
* Release close to data bank enable. The release apply stage reads the MSHR
  control word by PID (a 64 or 128-way mux), decides whether the chain closes,
  and drives the install's bank enable and address from that.
* Release close to PID pool. The same close decision frees the PID and updates
  the pool's free count.
* S3 resolution to request ready. The S3 outcome reaches ``req_ready_o``
  through the front end with no register, and the last inverter drives 431
  loads.
* Host address add. Table base plus index times entry size goes straight to
  ``ar_addr_o`` and ``aw_addr_o``. It shows only when the engine is alone,
  because inside ``sb_top`` the table base comes from a register.

Worst paths at 7fb32da
----------------------

From ``make synth-engine ENGINE=qpc SYNTH_MEMORY_LIMIT=16384`` at 7fb32da.
All of them still miss the 3.0 ns target in the netlist and pass the
estimate.

===============================  =========  =====  ==================================================
Cause                            Netlist    Depth  Example path
===============================  =========  =====  ==================================================
AXI R input to line RAM          -1,824 ps  24     r_valid_i to the MSHR line RAM read address
S3 resolution to retry queue     -1,397 ps  39     s3_ctl_q to retry_queue head_ready_q
S3 resolution to data bank       -1,052 ps  46     s3_ctl_q to the data bank address
S3 resolution to retry payload   -852 ps    36     s3_ctl_q to the retry payload read address
===============================  =========  =====  ==================================================

The S3 path to the data bank address was -711 ps (as an R input path) in the
first QPC run. It now starts at S3, and the 32-entry write-back lookup is on
it. An intermediate run at 068c130 showed a new path from the write-back
buffer's victim slot register through the S3 source choice to the data bank
address (-1,425 ps). Commit 83808b8 moved that compare onto a one-hot flag
beside the lookup, and it has left the list.

Worst paths at eb685fb
----------------------

From ``make synth-engine ENGINE=qpc SYNTH_MEMORY_LIMIT=16384`` at eb685fb.

===============================  =========  =====  ==================================================
Cause                            Netlist    Depth  Example path
===============================  =========  =====  ==================================================
AXI R input to line RAM          -1,793 ps  20     r_valid_i to the MSHR line RAM read address
S3 tag and victim to data bank   -874 ps    49     s3_ctl_q to the data bank address
S3 tag and victim to data bank   -696 ps    50     s3_ctl_q to the data bank enable
S3 tag and victim to data bank   -590 ps    52     s3_ctl_q to the data bank write data
===============================  =========  =====  ==================================================

The three retry queue causes have left the list. The queue now registers
the push and the resolve from S3 and applies them a cycle later, its lookup
compares the registered push as well, and the S3 request is written into
the next free slot ahead of its outcome. The read address of the payload RAM
and every write enable of the queue come from registers. In the run at
f7667f9, before the write slot and the full flag were registered, the
queue's resolve register still reached the control words at -1,380 ps,
through one unbuffered net of 56 loads.

The bank read and the write queue probe no longer wait for the S3 outcome,
and an install or S5 write no longer holds back a drain of the same entry.
This took the CAM, retry queue, write-back lookup and install off the bank
address, which went from -1,052 ps to -874 ps. The cone that is left
starts at the S3 set, runs through the tag forwarding compare, the way
state and PLRU reads of the set, the victim choice, the probe of the eight
queue entries and the drain choice, and ends on the bank address mux. About
1.5 ns of it is logic and the rest three unbuffered nets. Moving the state
and PLRU reads and the queue probe to S2 would be the next step. It is not
done. The estimate still passes, with 51 ps to spare, on the path from S3
to ``req_ready_o``.

Whole design at eb685fb
-----------------------

From ``make synth SYNTH_MEMORY_LIMIT=16384`` at eb685fb, the first run of
the whole design since the R and B registers of 2625105. The AXI R input
causes have left the list. The estimate passes with 59 ps to spare, on the
path from the QPC S3 control word to ``qpc_req_ready_o``.

=================================  =========  =====  ==================================================
Cause                              Netlist    Depth  Example path
=================================  =========  =====  ==================================================
Release select to line RAM         -2,004 ps  37     QPC release w1_pid_q to the line RAM read address
Release select to its own stage    -908 ps    37     QPC release w1_pid_q to w1_valid_q and w1_pid_q
S3 tag and victim to data bank     -884 ps    39     QPC s3_ctl_q to the data bank address
S3 tag and victim to data bank     -483 ps    60     MTT s3_ctl_q to the data bank address
Release select to payload RAM      -471 ps    36     QPC release w1_pid_q to the payload RAM read address
=================================  =========  =====  ==================================================

With the R register in place, the release engine's choice of the next PID
now starts at its own first-stage register, and that loop (select, line RAM
and payload RAM read, first stage) is the worst path of the design. It is
not yet looked at. The memory the run peaked at was not recorded.

What synthesis flagged in the RTL
---------------------------------

* Inferred memories over 4,096 bits built from flops. Up to b2af626 these
  were the QPC response FIFOs of ``sb_rsp_router`` (4 x 2,060 bits each, nine
  in the engine) and, not reported as a memory because each entry was written
  and read on its own, the data write queue (8 x 2,048 bits). They cost
  74,160 and 16,384 flops in QPC and were why ``make synth`` needed
  ``SYNTH_MEMORY_LIMIT=16384``. From 54dd9b4 the FIFOs and the QPC queue
  keep their data in RAMs behind ``sb_ram_1r1w`` (see the architecture's RAMs
  section), and the runs pass at the default limit.
* Indexes that can run past the end of an array, where simulation gives x and
  the netlist any value. These were ``rel_room``, ``spill_remaining``,
  ``spill_tail_q``, ``drain_ready`` and ``spill_head_q`` in
  ``sb_rsp_router.sv`` (arrays of nine requesters indexed by four bits) and
  ``w_line`` in ``sb_wb_buffer.sv``. Commits 068c130 and c6a288b removed
  them, and the QPC run at 7fb32da reports no such warning.
* 1,307 register bits turned out constant and were removed in the whole
  design. Most are unused control fields.
* No latch, combinational loop or multiply driven net was reported.

Place and route
---------------

``make pnr`` lays the design out one unit at a time in the stock ASAP7 flow
of OpenROAD-flow-scripts, from the synthesis netlist of the unit, with
``syn/pnr/config.mk`` and ``syn/pnr/constraints.sdc``. Each run ends with
``syn/pnr/signoff.tcl``, which writes the figures below after the flow's
own extraction. The register block, prefetcher, maintenance engine, AXI
master and translation unit are laid out whole at full size, and CQC,
SRQC, MPT and MTT whole at the reduced size given in the README (Place and
route). QPC is laid out whole at that size too, and also by its units at
release size
(``make pnr-unit UNIT=qpc_NAME``, tops in ``syn/pnr/tops/``), because even
reduced it is 354,000 cells, nine times the 40,000 that a run should stay
near.

The layout constraints keep the 3.0 ns clock and the 30% port budgets of
synthesis (900 ps maximum and 50 ps minimum on inputs, 900 ps and -20 ps on
outputs), but take the port delays against the clock at the clock pin of
one of the unit's registers (``-reference_pin``), not against the clock at
``clk_i``. Inside ``sb_top`` the registers on the other side of a unit's
ports sit on the same clock tree as the unit's own, so they launch and
capture about as late as the unit's registers do. Against the clock at
``clk_i``, which the earlier runs used, a port was timed a whole insertion
delay early. That cost nothing in a small unit, but in the reduced QPC
engine it left the input paths short of hold by up to the 960 ps of its
tree. With the reference pin each corner gets its own insertion delay once
the tree is built, and before the tree the clock is ideal, as in synthesis.
The reference is the first register that the timer lists, so a port is off
from a register of its own unit by the skew between the two, as any path
between two registers is. The timer counts RAM and register file macros
among the registers, and their clock pins can see the edge several hundred
ps before the flops do (QPC tag, below), so the constraints skip the clock
pins of memories and take the first one left. In a unit whose first listed
pin was already a flop's this is the same pin as before. For QPC retry,
synthesis at 05a9c7a showed the router's reader taking
``u_unit.bind_hole_q``, as the recorded run did.

We first gave the ports a virtual clock whose source latency the router set
from the tree, the earliest arrival at any corner as early latency and the
latest as late. Because one latency serves both corners, the hold check at
BC captured outputs at the WC arrival, and SRQC ended its clock tree step
with 8,766 endpoints short of hold (-166 ps at ``ar_addr_o[0]``) and hold
repair at its buffer limit (35,693 buffers). That run was stopped after its
clock tree step.

``rst_ni`` is timed as a data input, because inside ``sb_top`` it comes
from the reset synchronizer, a register on the same clock. Its recovery and
removal checks therefore count from the first placement on. The constraints
have no timing exception. ``make pnr-synth`` fails when synthesis or the
router's reader warns on a line of the constraints, except for synthesis's
note that it reads ``-reference_pin`` as the clock at that pin, which is
what the option means. The repair steps aim
20 ps past zero slack, for setup and for hold, because the extraction after
routing differs a little from their estimates.

A unit passes when every net is routed, the router reports no violation,
the worst setup slack and the worst hold slack are not negative at both WC
(SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), and the equivalence checker
proves the routed netlist equal to the unit's RTL with the macros compared
at their pins. The slack figures are in ps.

The last full run was a plain ``make pnr`` from a clean checkout at
211fbcc, with ``PNR_JOBS=2`` and ``PNR_CORES=3``. Its 25 jobs took 105
minutes. Every job passed but QPC tag, whose flow failed in global routing
(status 2), so the target failed in that one job. The six gate-level jobs
passed (Gate-level test, below). Its layouts gave these figures, all of the
RTL of 211fbcc:

==========  ======================  =======  ==================  ===  ========  =======  ========  =======  ===========  ======  ========
Unit        Size                    Cells    Routed nets         DRC  Setup WC  Hold BC  Setup BC  Hold WC  Equivalence  Result  Time (s)
==========  ======================  =======  ==================  ===  ========  =======  ========  =======  ===========  ======  ========
QPC         whole, reduced size     532,521  594,854 of 594,854  0    +31.5     +9.5     +542.0    +15.8    equal        pass    2,192
CQC         whole, reduced size     162,312  173,545 of 173,545  0    +241.1    +19.4    +714.8    +30.6    equal        pass    420
SRQC        whole, reduced size     162,312  173,545 of 173,545  0    +241.1    +19.4    +714.8    +30.6    equal        pass    433
MPT         whole, reduced size     162,009  173,239 of 173,239  0    +208.4    +16.2    +692.5    +26.2    equal        pass    452
MTT         whole, reduced size     123,418  128,782 of 128,782  0    +261.1    +14.8    +737.5    +25.0    equal        pass    319
QPC front   QPC unit, release size  66,170   103,988 of 103,988  0    +257.4    +17.7    +709.8    +40.5    equal        pass    194
QPC tag     QPC unit, release size  -        none, congested     -    -         -        -         -        not run      miss    -
QPC MSHR    QPC unit, release size  135,567  145,047 of 145,047  0    +295.6    +21.5    +759.2    +26.6    equal        pass    300
QPC router  QPC unit, release size  155,759  168,162 of 168,162  0    +308.8    +37.9    +697.3    +9.7     equal        pass    534
QPC WB      QPC unit, release size  30,028   34,168 of 34,168    0    +240.0    +47.2    +733.5    +34.8    equal        pass    111
QPC DWQ     QPC unit, release size  92,258   100,681 of 100,681  0    +138.7    +12.6    +671.4    +9.1     equal        pass    300
QPC retry   QPC unit, release size  39,911   44,696 of 44,696    0    +265.0    +36.0    +744.4    +21.1    equal        pass    155
QPC lock    QPC unit, release size  1,466    1,688 of 1,688      0    +754.2    +37.7    +981.6    +37.8    equal        pass    48
MTT MSHR    MTT unit, release size  140,390  143,447 of 143,447  0    +317.8    +26.1    +768.1    +0.6     equal        pass    505
CSR         whole, full size        67,627   69,086 of 69,086    0    +488.4    +32.0    +844.0    +28.9    equal        pass    212
Prefetch    whole, full size        5,176    5,245 of 5,245      0    +1,109.2  +36.9    +1,155.1  +37.8    equal        pass    58
Maint       whole, full size        3,610    3,982 of 3,982      0    +735.5    +37.2    +982.1    +69.4    equal        pass    54
AXI         whole, full size        11,825   15,666 of 15,666    0    +461.2    +31.7    +937.5    +51.9    equal        pass    67
Xlate       whole, full size        32,692   34,403 of 34,403    0    +629.9    +21.5    +916.9    +47.4    equal        pass    119
==========  ======================  =======  ==================  ===  ========  =======  ========  =======  ===========  ======  ========

Time is the flow's own, as in the tables below. The reduced QPC engine
passes for the first time (QPC at the reduced size, below). CQC, SRQC, MPT
and MTT hold the S1 move and the tag pipeline's bank read changes, and
pass. The other units came out figure for figure as in their last runs
below (the QPC front end at 81f0e09, the outstanding managers at 1f308ab,
the response router at 5aa992c, the write-back buffer and retry queue at
83d1f4b, the write queue at fd0ac84, the register block at d962a3e, the AXI
master at e450eaa, and the other units at 377ac36), since their
synthesized RTL did not change. The hold slack of the reduced QPC engine
at both corners, of the reduced CQC, SRQC, MPT and MTT engines and the QPC
front end at BC, of the response router and MTT's outstanding manager at
WC and of the write queue at both corners is under the 20 ps that repair
aims for, though not negative.

From ``make pnr-unit UNIT=NAME`` (the flow's figures in
``build/pnr/NAME.rpt``). Each row names the commit that its synthesis run
took. The RTL is the same in every one of them. The runs in this first
table were made with the earlier constraints, which took the port delays
against the clock at ``clk_i``. Every unit of this table has been run
again under the present ones (second table, and QPC in the run at 211fbcc
above).

========  =======  =======  ======  ==========  ==================  ===  ========  =======  ========  =======  ===========  ======  ========
Unit      Commit   Cells    Macros  Area (um2)  Routed nets         DRC  Setup WC  Hold BC  Setup BC  Hold WC  Equivalence  Result  Time (s)
========  =======  =======  ======  ==========  ==================  ===  ========  =======  ========  =======  ===========  ======  ========
CSR       4b1a1ef  12,595   0       1,784.3     14,019 of 14,019    0    +570.5    +30.4    +888.5    +36.5    equal        pass    71
Prefetch  bb323c3  4,959    0       450.4       5,016 of 5,016      0    +1,122.0  +34.0    +1,160.3  +36.6    equal        pass    141
Maint     4b1a1ef  3,734    0       510.4       4,106 of 4,106      0    +744.5    +30.7    +986.2    +35.1    equal        pass    61
AXI       bb323c3  14,425   0       1,540.8     18,266 of 18,266    0    +529.7    +33.9    +942.3    +58.3    equal        pass    102
Xlate     4b1a1ef  35,405   0       4,799.0     37,081 of 37,081    0    +454.1    +24.4    +827.8    +52.9    equal        pass    309
CQC       bb323c3  203,760  63      49,902.4    214,695 of 214,695  0    +202.3    +18.5    +716.1    +30.0    equal        pass    978
MTT       4476505  143,089  33      40,321.6    148,159 of 148,159  0    +138.4    +20.1    +682.1    +30.0    equal        pass    582
QPC       30556c4  826,629  410     190,068.8   888,681 of 888,681  0    -558.1    -397.6   +367.6    -676.7   equal        miss    2,572
========  =======  =======  ======  ==========  ==================  ===  ========  =======  ========  =======  ===========  ======  ========

The CQC run stopped at the merge of the GDS, after its final report,
because the platform has no GDS of the register file macros. Commit a240b57
lets them stay empty, as the platform already lets the fakerams. Its
figures and its routed netlist come from the final report, which the flow
writes before the merge.

Under the present constraints, with the port delays against a register's
clock pin (the first table's columns, and the reference pin that each run
took). The runs' own records name aaf033f, a commit with the same tree as
0104491 that was since replaced on the branch. The rows at e450eaa are
later runs. Between the two commits the RTL of the engines changed (the
write queue's drain choice, the outstanding manager's command decode, a
PID's index taken by a mask), and the maintenance engine and the
prefetcher took two helpers from the package, so the two sets of rows are
not of the same RTL. The rows of the QPC retry queue at 933d0a7 and the
front end at 9b85681 are second attempts, and the RTL of those two units is
that of e450eaa. The rows at fd0ac84 are of the RTL in which
the data bank controls come from registers and the decisions on a line's
error flags are taken at S5 (the changes after 3e48146). So are the rows at
the later commits 71f633a, 2953c99, 2fc5eb2, 24d57d8, db252dd, c205312,
e6ac5b0 and ee40111, which change only this document and the layout
settings. The QPC tag row at ee40111 is of the tag pipeline's new RTL (QPC
tag, below). The engine rows at e450eaa and 1449b0d were laid out
from tops that left the maintenance outputs unconnected, and the rows at
933d0a7, 911f81f and bba3e4e below each of them from the present tops,
which connect them (see below):

==========  ======================  =======  =======  ======  ==========  ==================  =====  ========  =======  ========  =======  ===========  =======  ========
Unit        Size                    Commit   Cells    Macros  Area (um2)  Routed nets         DRC    Setup WC  Hold BC  Setup BC  Hold WC  Equivalence  Result   Time (s)
==========  ======================  =======  =======  ======  ==========  ==================  =====  ========  =======  ========  =======  ===========  =======  ========
Maint       whole, full size        0104491  3,610    0       501.0       3,982 of 3,982      0      +735.5    +37.2    +982.1    +69.4    equal        pass     114
SRQC        whole, reduced size     e450eaa  163,201  63      46,611.1    174,139 of 174,139  0      +221.1    +21.2    +708.5    +23.0    equal        pass     1,020
SRQC        whole, reduced size     911f81f  166,102  63      46,861.2    177,039 of 177,039  0      +180.1    +17.4    +673.7    +27.4    equal        pass     1,324
SRQC        whole, reduced size     c205312  158,974  63      45,535.1    169,892 of 169,892  0      +145.5    +18.3    +666.6    +26.2    equal        pass     549
MPT         whole, reduced size     e450eaa  164,850  63      46,782.1    175,781 of 175,781  0      +220.1    +19.1    +700.5    +27.5    equal        pass     1,214
MPT         whole, reduced size     911f81f  n/a      63      n/a         not finished        51     n/a       n/a      n/a       n/a      not run      stopped  3,165
MPT         whole, reduced size     bba3e4e  166,524  63      46,913.7    177,470 of 177,470  0      +224.9    +20.3    +721.8    +28.4    equal        pass     1,149
MPT         whole, reduced size     e6ac5b0  160,844  63      46,046.7    171,757 of 171,757  0      +131.2    +19.9    +662.0    +24.6    equal        pass     496
CQC         whole, reduced size     1449b0d  163,201  63      46,611.1    174,139 of 174,139  0      +221.1    +21.2    +708.5    +23.0    equal        pass     1,284
CQC         whole, reduced size     933d0a7  n/a      63      n/a         none, congested     n/a    n/a       n/a      n/a       n/a      not run      miss     1,635
CQC         whole, reduced size     911f81f  166,102  63      46,861.2    177,039 of 177,039  0      +180.1    +17.4    +673.7    +27.4    equal        pass     1,589
CQC         whole, reduced size     db252dd  158,974  63      45,535.1    169,892 of 169,892  0      +145.5    +18.3    +666.6    +26.2    equal        pass     523
MTT         whole, reduced size     e450eaa  130,142  33      39,263.3    135,220 of 135,220  0      +345.0    +17.3    +781.0    +28.7    equal        pass     794
MTT         whole, reduced size     933d0a7  128,566  33      39,228.5    133,646 of 133,646  0      +319.0    +20.0    +746.3    +26.8    equal        pass     1,316
MTT         whole, reduced size     2fc5eb2  125,841  33      38,359.9    130,894 of 130,894  0      +339.3    +18.2    +765.4    +27.1    equal        pass     491
CSR         whole, full size        e450eaa  11,085   0       1,653.1     12,509 of 12,509    0      +533.8    +33.6    +876.9    +27.0    equal        pass     214
Prefetch    whole, full size        e450eaa  4,856    0       442.2       4,913 of 4,913      0      +1,108.2  +36.5    +1,154.2  +39.9    equal        pass     98
AXI         whole, full size        e450eaa  11,825   0       1,326.8     15,666 of 15,666    0      +461.2    +31.7    +937.5    +51.9    equal        pass     122
Xlate       whole, full size        e450eaa  32,243   0       4,528.4     33,919 of 33,919    0      +634.4    +22.2    +917.0    +47.7    equal        pass     216
QPC lock    QPC unit, release size  0104491  1,466    0       191.1       1,688 of 1,688      0      +754.2    +37.7    +981.6    +37.8    equal        pass     152
QPC lock    QPC unit, release size  fd0ac84  1,466    0       191.1       1,688 of 1,688      0      +754.2    +37.7    +981.6    +37.8    equal        pass     173
QPC WB      QPC unit, release size  0104491  25,493   45      7,339.7     29,633 of 29,633    0      +253.2    +34.7    +748.1    -14.2    equal        miss     455
QPC WB      QPC unit, release size  71f633a  25,332   45      7,319.7     29,472 of 29,472    0      +226.1    +35.0    +733.7    +3.6     equal        pass     137
QPC retry   QPC unit, release size  0104491  34,732   36      12,693.6    39,479 of 39,479    0      +115.8    +41.5    +654.2    +31.3    not proved   miss     690
QPC retry   QPC unit, release size  e450eaa  34,732   36      12,693.6    39,479 of 39,479    0      +115.8    +41.5    +654.2    +31.3    not proved   miss     576
QPC retry   QPC unit, release size  933d0a7  34,732   36      12,693.6    39,479 of 39,479    0      +115.8    +41.5    +654.2    +31.3    equal        pass     524
QPC retry   QPC unit, release size  fd0ac84  34,253   36      12,636.2    39,000 of 39,000    0      +312.8    +37.8    +761.9    +29.4    equal        pass     250
QPC DWQ     QPC unit, release size  e450eaa  87,946   90      19,187.4    96,354 of 96,354    0      +161.9    +19.1    +699.0    +31.6    equal        pass     1,479
QPC DWQ     QPC unit, release size  fd0ac84  92,258   90      19,473.7    100,681 of 100,681  0      +138.7    +12.6    +671.4    +9.1     equal        pass     573
QPC router  QPC unit, release size  e450eaa  158,365  135     32,441.3    170,763 of 170,763  0      +311.3    +35.1    +708.9    +2.9     equal        pass     2,772
QPC router  QPC unit, release size  2953c99  151,080  135     32,088.5    163,483 of 163,483  0      +319.8    +31.3    +705.0    -1.8     equal        miss     886
QPC MSHR    QPC unit, release size  2fd0ef4  166,875  68      36,139.6    177,065 of 177,065  0      +287.8    +27.5    +713.3    +16.1    equal        pass     1,277
QPC MSHR    QPC unit, release size  3e48146  162,231  68      35,563.4    172,432 of 172,432  0      +268.7    +25.1    +739.2    +15.6    equal        pass     357
QPC front   QPC unit, release size  1a57c01  61,886   0       5,877.8     99,595 of 99,595    0      -524.7    +37.1    +255.8    +41.4    equal        miss     601
QPC front   QPC unit, release size  9b85681  60,821   0       5,761.1     98,530 of 98,530    0      +27.9     +37.3    +594.9    +38.3    equal        pass     1,331
QPC front   QPC unit, release size  71f633a  61,328   0       5,832.0     99,044 of 99,044    0      -561.3    +33.6    +249.2    +30.2    equal        miss     344
QPC front   QPC unit, release size  24d57d8  -        0       -           not extracted       1      -         -        -         -        equal        miss     524
QPC tag     QPC unit, release size  7fec6e8  -        80      -           not all routed      336    -         -        -         -        not run      miss     5,831
QPC tag     QPC unit, release size  05a9c7a  -        80      -           not extracted       329    -         -        -         -        equal        miss     2,396
QPC tag     QPC unit, release size  ee40111  -        80      -           not extracted       2,587  -         -        -         -        equal        miss     1,626
MTT MSHR    MTT unit, release size  81f25a7  -        17      -           not closed          2,426  -         -        -         -        equal        miss     6,515
MTT MSHR    MTT unit, release size  1398cd7  -        17      -           not all routed      1,760  -         -        -         -        not run      miss     2,941
MTT MSHR    MTT unit, release size  d606c6f  -        17      -           not all routed      1,795  -         -        -         -        not run      miss     753
MTT MSHR    MTT unit, release size  a4489e4  -        17      -           none, congested     n/a    -         -        -         -        not run      miss     363
CSR         whole, full size        d962a3e  67,627   0       10,798.6    69,086 of 69,086    0      +488.4    +32.0    +844.0    +28.9    equal        pass     166
Prefetch    whole, full size        377ac36  5,176    0       488.2       5,245 of 5,245      0      +1,109.2  +36.9    +1,155.1  +37.8    equal        pass     41
Xlate       whole, full size        377ac36  32,692   0       4,590.9     34,403 of 34,403    0      +629.9    +21.5    +916.9    +47.4    equal        pass     103
Maint       whole, full size        377ac36  3,610    0       501.0       3,982 of 3,982      0      +735.5    +37.2    +982.1    +69.4    equal        pass     135
QPC lock    QPC unit, release size  377ac36  1,466    0       191.1       1,688 of 1,688      0      +754.2    +37.7    +981.6    +37.8    equal        pass     42
QPC WB      QPC unit, release size  377ac36  25,332   45      7,319.7     29,472 of 29,472    0      +226.1    +35.0    +733.7    +3.6     equal        pass     80
QPC router  QPC unit, release size  377ac36  151,080  135     32,088.5    163,483 of 163,483  0      +319.8    +31.3    +705.0    -1.8     equal        miss     524
QPC DWQ     QPC unit, release size  377ac36  92,258   90      19,473.7    100,681 of 100,681  0      +138.7    +12.6    +671.4    +9.1     equal        pass     211
QPC retry   QPC unit, release size  377ac36  35,980   36      12,865.1    40,739 of 40,739    0      +234.4    +33.0    +715.3    +22.0    equal        pass     117
QPC MSHR    QPC unit, release size  377ac36  168,790  68      36,587.0    179,009 of 179,009  0      +300.3    +28.0    +743.9    +18.5    equal        pass     356
CQC         whole, reduced size     377ac36  162,490  63      46,164.7    173,724 of 173,724  0      +204.8    +17.9    +686.5    +27.1    equal        pass     413
SRQC        whole, reduced size     377ac36  162,490  63      46,164.7    173,724 of 173,724  0      +204.8    +17.9    +686.5    +27.1    equal        pass     448
MPT         whole, reduced size     377ac36  162,385  63      46,506.5    173,618 of 173,618  0      +180.3    +12.4    +683.8    +27.1    equal        pass     401
MTT         whole, reduced size     377ac36  128,270  33      38,817.8    133,654 of 133,654  0      +134.2    +15.1    +678.0    +23.6    equal        pass     251
QPC front   QPC unit, release size  377ac36  -        0       -           not extracted       2      -         -        -         -        not run      miss     476
MTT MSHR    MTT unit, release size  377ac36  -        17      -           not all routed      445    -         -        -         -        not run      miss     1,783
QPC tag     QPC unit, release size  377ac36  -        80      -           not extracted       238    -         -        -         -        not run      miss     1,774
QPC router  QPC unit, release size  5aa992c  155,759  135     32,524.4    168,162 of 168,162  0      +308.8    +37.9    +697.3    +9.7     equal        pass     440
QPC WB      QPC unit, release size  d6e435d  26,310   45      7,411.6     30,450 of 30,450    0      +240.8    +30.8    +733.6    -14.6    equal        miss     71
QPC WB      QPC unit, release size  83d1f4b  30,028   45      7,710.3     34,168 of 34,168    0      +240.0    +47.2    +733.5    +34.8    equal        pass     103
QPC retry   QPC unit, release size  83d1f4b  39,911   36      13,250.8    44,696 of 44,696    0      +265.0    +36.0    +744.4    +21.1    equal        pass     126
QPC MSHR    QPC unit, release size  83d1f4b  169,361  68      36,521.0    179,575 of 179,575  0      +230.8    +16.6    +720.1    +10.0    equal        pass     801
CQC         whole, reduced size     83d1f4b  164,215  63      46,283.1    175,446 of 175,446  0      +176.2    +10.8    +681.5    +28.7    equal        pass     453
SRQC        whole, reduced size     83d1f4b  164,215  63      46,283.1    175,446 of 175,446  0      +176.2    +10.8    +681.5    +28.7    equal        pass     445
MPT         whole, reduced size     83d1f4b  165,081  63      46,748.3    176,314 of 176,314  0      +216.6    +18.6    +688.2    +28.6    equal        pass     663
MTT         whole, reduced size     83d1f4b  135,326  33      39,350.9    140,711 of 140,711  0      +157.3    +18.4    +683.8    +31.8    equal        pass     378
QPC tag     QPC unit, release size  83d1f4b  353,274  80      244,805.1   390,322 of 390,322  0      -426.4    +17.5    +270.1    +32.2    equal        miss     1,549
MTT MSHR    MTT unit, release size  83d1f4b  -        17      -           not all routed      2,098  -         -        -         -        not run      miss     -
MTT MSHR    MTT unit, release size  b2ef4f4  -        17      -           not all routed      445    -         -        -         -        not run      miss     -
QPC MSHR    QPC unit, release size  1f308ab  135,567  68      32,374.8    145,047 of 145,047  0      +295.6    +21.5    +759.2    +26.6    equal        pass     253
CQC         whole, reduced size     1f308ab  161,014  63      46,110.0    172,235 of 172,235  0      +234.5    +16.3    +695.7    +24.6    equal        pass     352
SRQC        whole, reduced size     1f308ab  161,014  63      46,110.0    172,235 of 172,235  0      +234.5    +16.3    +695.7    +24.6    equal        pass     419
MPT         whole, reduced size     1f308ab  163,729  63      46,434.8    174,947 of 174,947  0      +197.3    +19.4    +718.5    +24.9    equal        pass     431
MTT         whole, reduced size     1f308ab  121,881  33      38,478.6    127,248 of 127,248  0      +275.3    +18.4    +750.0    +30.6    equal        pass     231
MTT MSHR    MTT unit, release size  1f308ab  140,390  17      22,789.1    143,447 of 143,447  0      +317.8    +26.1    +768.1    +0.6     equal        pass     293
QPC front   QPC unit, release size  81f0e09  66,170   0       6,640.1     103,988 of 103,988  0      +257.4    +17.7    +709.8    +40.5    equal        pass     467
QPC tag     QPC unit, release size  06a1b97  338,182  80      243,638.7   375,231 of 375,231  0      -499.6    -5.4     +239.8    +1.5     not run      miss     2,422
QPC tag     QPC unit, release size  983073d  -        80      -           not finished        -      -         -        -         -        not run      stopped  -
QPC tag     QPC unit, release size  6d42ae7  -        80      -           congested           -      -         -        -         -        not run      miss     1,781
==========  ======================  =======  =======  ======  ==========  ==================  =====  ========  =======  ========  =======  ===========  =======  ========

The rows at d962a3e and 377ac36 are of way partitioning (Way
partitioning, above). The CSR row is of the register block as it stands
(its RTL did not change after d962a3e), and the rows at 377ac36 are of the
way-partitioning RTL before its last change, which took the reset off the
two mask registers of S2 and S3 in the tag pipeline, so the engine rows and
QPC tag do not carry that change. Every unit whose RTL changed passed but
three, each a unit that missed in both of its earlier runs, laid out again
with the same floorplan: the QPC front end routed with 2 router violations
(shorts on input nets at the die edge) and its extraction refused, with
setup at WC +78.9 ps after global routing, and MTT's outstanding manager
left 445 violations and unrouted nets, +113.6 ps after global routing. The
QPC tag, laid out with the pin placement of 50ccb97 (QPC tag, below) for
the first time in a whole run, left 238 router violations, where the run
at ee40111 left 2,587, and the extraction refused 137 shorts, with setup at
WC -342.6 ps after the clock tree and -656.8 ps after global routing. The
routed netlist of these three was not checked for equivalence, because the
flow stopped before its final netlist. The QPC lock table, write-back buffer,
response router and write queue match their earlier rows cell for cell,
because the function field does not reach them past synthesis, which
removes the unused bits.

The rows at 5aa992c, d6e435d and 83d1f4b are of the RTL that
mends five faults of release 1.1 (Design review, rows 53 to 56 and q4).
They are judged on setup and hold at both corners. The response router's
RTL did not change (5aa992c). With its hold aim at 40 ps it passes, where
at 377ac36 it ended 1.8 ps short of hold at WC. The write-back buffer ended
14.6 ps short of hold at WC at d6e435d, with the 20 ps aim, and passes with
an aim of 50 ps at 83d1f4b. The retry queue, the outstanding manager, the
four reduced engines and the write-back buffer pass. The QPC tag pipeline,
on the floorplan of its run at 377ac36, now routes with no violation, its
extraction runs and its routed netlist is proved equal, but it misses setup
at WC by 426.4 ps (total negative slack -24,127 ps). Its worst path is
the port-to-port path of its earlier runs, from ``inst_line_i[2]`` to
``bank_rd_o[0]`` under the two 900 ps port budgets, and the register to
register paths were not listed separately. MTT's outstanding manager, on
the floorplan of its earlier runs, left 2,098 router violations and
unrouted nets, so the flow stopped in detailed routing before its final
netlist, which was not checked for equivalence. Its setup at WC after
global routing was -251.8 ps (total -216,378 ps), on a path from the
input ``wb_line_i[67]`` to a head status register of the CAM table, where
the run at 377ac36 had +113.6 ps. The QPC front end, lock table
and write queue were not laid out again: the lock table's and write
queue's RTL did not change, and the front end's changed only in an
assertion of the arbiter, which synthesis does not see. The register
block, prefetcher, maintenance engine, AXI master and translation unit did
not change either.

The rows at b2ef4f4 and 1f308ab come from the present flow and settings.
The row at b2ef4f4 is of the RTL before the mends (that of 377ac36 for this
unit) and gives its figures of 377ac36 again, 445 router violations and
+113.6 ps of setup at WC after global routing, so the miss at 83d1f4b came
from the RTL (Design review, row 57). The rows at 1f308ab are of the
RTL with the write-back match flop, which changes the outstanding manager
and so every unit that holds it. MTT's outstanding manager now has 121,482
cells after synthesis instead of 201,955 and 1,316 fewer pins. It routes
with no violation, has +292.1 ps of setup at WC after global routing, passes
setup and hold at both corners and is proved equal. Its hold slack at WC is
+0.6 ps, under the 20 ps that repair aims for, though not negative. The QPC
outstanding manager and the four reduced engines pass as well. The QPC
retry queue, write-back buffer and response router keep their RTL and rows
of 83d1f4b and 5aa992c, because the write-back buffer's new assertion is
not built. No ECO or metal-change script or patch exists in the tree, and
no layout used one.

The row at 81f0e09 is of the RTL in which the S1 registers of a grant sit
in the front end (Architecture, Pipeline), so the grant select of the
2,048 data and 256 mask bits ends at a register and no longer at the
unit's outputs. Only the ready outputs and the grant valid, requester and
replay flag are still reached from the inputs in the same cycle. In the
synthesis netlist the worst of those paths runs from ``dwq_free_i`` to
``req_ready_o`` with +139.1 ps under the two port budgets, where the path
to ``grant_mask_o`` had +17.8 ps. The pin script keeps only the control
group (941 pins in the middle 80 um of the top edge), since the mask bits
no longer need to sit beside it. The pin layers and the 2.4% core are
unchanged, and the core is now 372 um square, because the unit has 2,365
more registers (2,448 in the synthesis netlist). The first run passes. It routed with no violation, and
the worst setup slack at WC was +125.3 ps after the clock tree and
+212.8 ps after global routing. The worst setup path at WC runs from
``retry_free_i[4]`` through 35 cells to ``req_ready_o[0]`` and takes
921 ps between the port budgets (+257.4 ps). Hold repair inserted 36 and
608 buffers. The worst hold path at BC runs from ``u_unit.s1_data_q[61]``
to the output ``s1_data_o[61]`` (+17.7 ps, under the 20 ps that repair
aims for, though not negative), with the reference pin at
``u_unit.g_lock_open.lock_count_q[0]``. The routed netlist was proved
equal to its RTL in 19 s, the flow took 467 s and the whole ``make
pnr-unit`` about 500 s. The same change moves the S1 registers out of the
tag pipeline, so the QPC tag unit now takes them at its ports and reads
the tag RAM from an input, and the engines at the reduced size hold the
changed front end and tag pipeline. None of these was laid out again.

The QPC units are laid out through tops that instance the unit with
``sb_pkg::CfgQpc`` and the parameters that ``sb_cache`` passes it (the
request or response type, and the response router's data mask). The tops
are written from the units' port lists by
``syn/pnr/tops/make_qpc_tops.py``, so they have to be written again after a
change of ports. The same script writes the top of MTT's outstanding
manager with ``sb_pkg::CfgMtt``, to which ``sb_cache`` passes nothing
else. The tag pipeline's top is written by hand (QPC tag, below). QPC
lock is ``sb_lock_table``, and QPC WB the write-back buffer
``sb_wb_buffer`` with its 32 slots. The reference pins were
``cmd_q[0]`` (Maint), ``u_unit.held_q[0]`` (QPC lock) and
``u_unit.fetch_beat_q[0]`` (QPC WB). The write-back buffer's tree reaches
its registers and macros between 271 ps and 537 ps, and its hold repair
added 4,987 buffers for 2,292 endpoints. Its worst hold endpoint before
repair was a port of the macro read data (``rd_data_o[447]``, -39 ps). Its -14 ps of hold at WC misses the sign-off. Each routed netlist was proved equal to its
RTL (4 s and 29 s).

The lock table was laid out again at fd0ac84, where its drop ports take
the S5 names (``s5_drop_i`` and the rest). The change renames those ports
and adds an assertion, which synthesis does not build, and the run gave
the same figures as at 0104491. It passes with +754.2 ps of setup at WC
(``s3_line_i[4]`` through 13 cells to ``s3_owner_o``) and +37.7 ps of hold
at BC, with no hold buffer. The routed netlist was proved equal in 4 s,
the flow took 173 s and the whole ``make pnr-unit`` 182 s, with a peak of
0.4 GB in the merge of the GDS.

The write-back buffer was laid out again at 71f633a, whose RTL is that of
fd0ac84. A victim's poison flag now comes a cycle after its data, so the
buffer keeps the slot for a cycle (``poison_due_q``) before it marks the
slot poisoned or queues its write address. It passes with +226.1 ps of
setup at WC (``lookup_line_i[19]`` through 34 cells to
``lookup_poisoned_o``) and +35.0 ps of hold at BC, and its hold at WC is now
+3.6 ps. Hold repair inserted 3,754 and 573 buffers for 2,160 and 65
endpoints. The routed netlist was proved equal in 12 s, the flow took
137 s and the whole ``make pnr-unit`` 153 s, and detailed routing peaked
at 1.0 GB.

QPC retry is ``sb_retry_queue`` with its 40 slots. It routed with no
violation and meets setup at WC and hold at BC (reference pin
``u_unit.bind_hole_q``, tree 338 ps to 589 ps, 5,061 hold buffers for
2,034 endpoints, the worst before repair ``replay_data_o[130]`` at -36 ps).
Its equivalence check ended without an answer (exit status 2) after
1,863 s, against 29 s for the write-back buffer, because it found no pairing
between the registers of the RTL and of the routed netlist. The run is a
miss until the netlist is proved.

We laid the retry queue out again at e450eaa, since the earlier routed
netlist was gone, and it came out with the same figures. Three more checks
were run by hand, and each ended again with exit status 2. On the synthesis
netlist with a 900 s budget, the checker ran out of time and asked for the
reset. With the reset held for one cycle, the routed netlist ended after
3,134 s with 2,651 compare points unresolved, ``bind_ctl_o`` first. With
the registers that no reset sets also allowed to start at any value after
reset, it ended after 2,447 s with 2,199. None of the runs found an input
sequence on which the two sides differ, and none found a pairing of their
registers. The outputs named first, ``bind_ctl_o`` and ``bind_way_o``, show
the control and way words of the bind slot whether the slot is valid or not,
and those words have no reset. The settings are listed in ``tools/``
(README, Layout, equivalence and the gate-level test). The retry queue stayed
a miss after those runs. The peak of a check was 2.3 GB.

The third layout, at 933d0a7 with the same RTL, came out with the same
figures again (524 s, peak 1.1 GB), and its routed netlist is now proved
equal to its RTL in 56 s, so the retry queue passes. The cause was not in
the registers. The synthesis and routed netlists hold the same 4,070
flip-flops under the RTL's names (2,240 of them, ``ctl_q`` and ``way_q``,
with no reset), and the checker's reference holds 4,070 too. Nothing was
merged, copied, renamed or re-encoded. Instead, the queue reads six vectors of 40
entries by 6-bit slot pointers, at ``head_q``, ``side_slot_q`` and the bind
slot (the six reads that synthesis warns of), and the reference gives x
where a pointer is past the end, as simulation does. A check with the
registers paired by name ended without an answer too, and in each of the
16 differences it listed (``bind_ctl_o``) a slot pointer held 40 to 63 and
the x had been given the value that the netlist did not have. By default
the netlist must match every value of such an x, which no pairing of
registers can do. Letting the x take any value, which is what the RTL
gives there, settles it, and the pass line
names that setting (``tools/``, README, Layout, equivalence and the
gate-level test). The slot pointers wrap from 39 to 0, so in use they never
reach those values, though that was read from the RTL and not proved.

The retry queue was laid out a fourth time at fd0ac84, where it takes the
line data and mask at S5 (``s5_data_i``, ``s5_mask_i``), and it passes
with +312.8 ps of setup at WC and +37.8 ps of hold at BC. Its worst setup
path at WC runs from ``lock_held_i[3]`` through 34 cells to
``replay_valid_o``, and hold repair inserted 1,474 and 947 buffers for 896
and 336 endpoints (reference pin ``u_unit.bind_hole_q``). The routed
netlist was proved equal in 17 s, the flow took 250 s and the whole ``make
pnr-unit`` 280 s, and detailed routing peaked at 1.0 GB.

The front end was started at 0104491 and stopped in
global placement after 16 minutes, with the machine loaded by other jobs,
because it could not have finished in the time left.

QPC front is the front end ``sb_frontend``, run again at 1a57c01 (RTL of
e450eaa) on a machine that was then lightly loaded. It routed with no
violation and holds at BC, but misses setup at WC by 524.7 ps (TNS
-408,835 ps). The worst path runs straight through the unit, from the
input ``retry_free_i[0]`` to the output ``grant_mask_o[254]``, and takes
1,720 ps through about 64 cells between the two 900 ps port budgets. The
core is sized for its 40,052 pins (0.8% utilization), so a path from one
edge to another crosses a wide die. This is a port-to-port path of the
RTL. The
routed netlist was proved equal to its RTL in 28 s. The flow took 601 s,
and its largest step peaked at 2.8 GB.

We ran the front end again at 9b85681, with the same RTL and a new
floorplan. The reports of the first run were gone, so the cause was read
from the synthesis netlist and from this run. In synthesis, with ideal
wires, the worst path already takes 1,171 ps of the 1,200 ps that the two
port budgets leave (``retry_free_i[0]`` to ``grant_mask_o[190]``, 29 cells,
+29 ps). It runs through the room checks and the arbiter into the grant
select, and the select drives the data and mask bits of every requester,
whose pins lie all around the edge. So the cells leave almost nothing for
wire, and the wire grows with the die, which at 0.8% utilization was 566 um
wide. The front end's pins now also take M6 and M7 beside M4 and M5
(``PNR_PIN_LAYERS_H_qpc_front`` and ``PNR_PIN_LAYERS_V_qpc_front`` in
``syn/pnr/config.mk``), and its utilization is 2.4%. The die is then
328 um wide and has 47,632 pin slots, of which the 40,052 pins take 84%.
The other units keep M4 and M5 and their utilization (the flow's
``IO_PLACER_H``, ``IO_PLACER_V`` and ``CORE_UTILIZATION`` were printed for
every unit with the old and the new settings, and only the front end's
changed).

The run routed with no violation and passes, with +27.9 ps of setup at WC
and +37.3 ps of hold at BC. The worst setup path at WC is now
``retry_free_i[2]`` to ``grant_mask_o[114]``, 1,169 ps through 31 cells.
After detailed placement it was still -428 ps, and setup repair after the
clock tree (538 buffers inserted, 6,553 cells resized) and after global
routing closed it. The routed netlist was proved equal to its RTL in 57 s.
The flow took 1,331 s, on a machine loaded to about 24 on eight cores by
other jobs (741 s of CPU time), and its largest step peaked at 1.5 GB.

At 71f633a, with the RTL of fd0ac84 and the same settings, the front end
missed setup at WC by 561.3 ps (TNS -220,899 ps at the end of global
routing), though it routed with no violation, holds at BC with no hold
buffer, and its routed netlist was proved equal in 47 s. The RTL adds one
input (``lock_owner_line_i``), which holds back a client's request to the
line it has locked, and counts five stages in place of four for the retry
slots. The worst path runs from ``dwq_free_i[2]`` through 57 cells to
``grant_mask_o[194]`` and takes 1,751 ps between the port budgets. The
flow took 344 s, the whole ``make pnr-unit`` 400 s, and global routing
peaked at 1.4 GB.

The synthesis netlist is as tight as before, so we looked at the layout.
After detailed placement the worst slack was already -1,202 ps, against
-428 ps in the run at 9b85681, and setup repair brought it to -842 ps after
the clock tree and -660 ps after global routing. The pin placer had put
the arbitration inputs (``retry_free_i``, ``dwq_free_i``, ``req_valid_i``
and the rest) and the arbiter in the top left corner of the 328 um die.
The op, index and tag bits of the requests were spread along the edge, some
of them near the bottom (``req_i[2304]`` at 53 um up the left edge), so
the range check and the mask enable gather them from across the die. The
mask enable then goes out to the 256 mask multiplexers, which sit beside
their pins along the bottom edge. In our own timing of the routed netlist
(WC libraries, the flow's extracted parasitics, -552 ps at the worst
output) every one of the 256 mask outputs missed, by 441 ps to 552 ps
wherever its pin lay, and 613 of the 2,048 data outputs missed by up to
210 ps.

The second run at this RTL, at 24d57d8, keeps the narrow ports and the op,
index and tag bits of every request in the middle 80 um of the top edge,
and the mask bits of the requests, the replay and the grant in 110 um on
either side (``syn/pnr/qpc_front_pins.tcl``, which the flow sources before
pin placement as ``PRE_IO_PLACEMENT_TCL``). Synthesis gave the same figures
as at 71f633a. The worst slack at WC was -257 ps after detailed placement,
-224 ps after the repair that follows the clock tree and -131 ps after the
one that follows global routing (``grant_mask_o[175]``, 316 endpoints
short), so the grouping took about 950 ps off the placed paths but did not
close them. Hold needed no buffer. The detailed router then left one short
on M6 at the left edge (0.2 um, 243.7 um), between the nets of
``replay_data_i[310]`` and ``req_i[16072]``, where it found more nets than
tracks, and the final report refused to extract parasitics from the
layout, so this run has no sign-off slacks. Its routed netlist, which the
flow wrote before that report, was proved equal to its RTL in 10 s by
``make pnr-equiv``, run by hand. The flow took 524 s, the whole ``make
pnr-unit`` 536 s, and detailed routing peaked at 1.6 GB. The front end
missed at that RTL, on setup in the first run and on routing and setup in
the second. It missed again at 377ac36 (second table), and passes at
81f0e09, once the S1 registers of a grant sit in it (below the second
table).

QPC DWQ is the data write queue ``sb_dwq`` with its 24 entries, laid out at
e450eaa. It routed with no violation and passes. The worst setup path at
WC runs straight through the unit, from ``flight_line_i[83]`` to
``room_o`` (+161.9 ps). The worst hold path at BC runs from
``u_unit.g_rams.stage_line_q[2036]`` into a macro of the second RAM
(+19.1 ps, just under the 20 ps that repair aims for). Hold repair found
3,128 endpoints after the clock tree and 942 after global routing, and
inserted 2,630 and 1,776 buffers. The setup skew at the end is 261 ps. The
routed netlist was proved equal to its RTL in 199 s. The flow took 1,479 s,
and its largest step peaked at 2.2 GB.

We laid the write queue out again at fd0ac84, where its drains are
registered a cycle ahead (``drain_next_o`` and ``drain_next_set_o``), the
probe answers for every way, and a read-back port was added. It passes
with +138.7 ps of setup at WC and +12.6 ps of hold at BC, which is under
the 20 ps that repair aims for but not negative. The worst setup path at
WC runs straight through, from ``push_set_i[6]`` through 41 cells to
``probe_hit_o[0]``, and hold repair inserted 4,765 and 1,787 buffers for
7,792 and 1,652 endpoints (reference pin ``u_unit.age_q[0]``). The routed
netlist was proved equal in 55 s, the flow took 573 s and the whole
``make pnr-unit`` 652 s, and detailed routing peaked at 2.0 GB.

QPC router is the response router ``sb_rsp_router`` with its nine ports and
135 register files, laid out at e450eaa. It routed with no violation and
passes. Its worst setup path at WC also runs straight through, from
``s5_requester_i[0]`` to ``rsp_o[10461]`` (+311.3 ps). Hold repair found
12,868 endpoints after the clock tree and 2,005 after global routing, and
inserted 13,885 and 2,890 buffers. The setup skew at the end is 300 ps.
The routed netlist was proved equal to its RTL in 187 s. The flow took
2,772 s, and its largest step peaked at 3.5 GB.

We laid the router out again at 2953c99, whose RTL is that of fd0ac84. A
replayed hit now answers at S5 behind the responses that its requester
still has waiting (the new input ``s5_queue_i``), and hits kept for the
retry queue are held at S5 instead of S4. It passes with +319.8 ps of
setup at WC and +31.3 ps of hold at BC. The worst setup path at WC runs
straight through, from ``s5_requester_i[3]`` through 50 cells to
``rsp_o[8197]``, and hold repair inserted 9,202 and 3,326 buffers for
8,236 and 2,741 endpoints (reference pin ``u_unit.bank_raddr_q[0]``). Its
hold at WC is -1.8 ps, which misses the sign-off. At 5aa992c, on the same
RTL, its hold repair aims 40 ps past zero in place of 20 (``syn/pnr/config.mk``),
and it passes at both corners with +9.7 ps of hold at WC and +37.9 ps at BC,
at the cost of 4,679 more cells. The routed netlist was proved
equal in 76 s, the flow took 886 s and the whole ``make pnr-unit`` 1,024 s,
and detailed routing peaked at 3.6 GB.

QPC MSHR is the outstanding manager ``sb_mshr`` with its 64 PIDs, laid out
at 2fd0ef4, whose RTL is that of e450eaa. It routed with no violation and
meets setup at WC and hold at BC. Its worst setup path at WC runs straight
through, from ``own_wait_i[3]`` to ``rel_ctl_o[18]`` (+287.8 ps). Hold
repair found 5,019 endpoints after the clock tree and 3,161 after global
routing, and inserted 8,602 and 6,188 buffers. The setup skew at the end
is 334 ps. The routed netlist was proved equal to its RTL in 150 s, so
the unit passes. The flow took 1,277 s, and its largest step peaked at
3.9 GB.

We laid the outstanding manager out again at 3e48146, with the RTL of
that commit. Since 2fd0ef4 the payload RAM is written at the pool's next PID ahead
of the S3 command's decode (119cbfb, with the write index computed once in
560ad4c), the fetch issue and the wake offer share one offer register
(009324e), and the top has the payload write ports (7b87856), which bring
the pins to 12,437. Synthesis gave 117,850 cells and 16,423 registers,
-166 ps before buffering (``u_release.w1_pid_q`` back into itself through
21 cells) and an estimate of +32 ps. The layout routed with no violation
and passes again, with +268.7 ps of setup at WC and +25.1 ps of hold at
BC. The worst setup path at WC now runs from the input ``wb_line_i[364]``
through 33 cells into the fill's ready queue count
(``u_unit.u_fill.u_ready_queue.count_q[6]``). The tree reaches the
registers and macros between 370 ps and 732 ps (reference pin
``u_unit.spill_pid_q[0]``). Hold repair found 3,730 endpoints after the
clock tree and 794 after global routing, and inserted 8,043 and 3,131
buffers. The setup skew at the end is 344 ps. The routed netlist was
proved equal to its RTL in 94 s. The flow took 357 s on a machine at a
load of about 4, and detailed routing peaked at 3.9 GB.

MTT MSHR is MTT's outstanding manager ``sb_mshr`` at its 128 PIDs, laid
out at 81f25a7 with the core setting of the QPC one (20%). Synthesis gave
190,563 cells, 17,161 registers, 17 ``fakeregfile_128x64`` macros and
5,246 pins, and its netlist meets the clock before buffering. It
misses. The detailed router stopped after one round with 2,426 violations
(1,152 metal spacing, 501 end-of-line, 369 end-of-line keep-out, 233
corner spacing and 146 shorts, nearly all on M4), and the flow's final
report then refused to extract parasitics from a layout with 180 faults,
so there are no sign-off slacks and the summary was not written. The
violations sit in the columns between x = 250 um and 375 um of the 400 um
die, where the macro placer put the 17 register files along the right
edge and in the corners beside it, some of them side by side with less
than their 10 um halos between them (0.3 um between two of them), and the
router names pins hemmed in by obstructions or supply wires. The cause is in the macro
placement, so a second run with the macros kept apart would be worth it,
but there was no time left for one. Before routing the unit closed
timing: after the clock tree (270 ps to 552 ps, reference pin
``u_unit.spill_pid_q[0]``) and after global routing, repair ended at
+155 ps and +119 ps of setup at WC, and hold repair inserted 1,715 and
3,652 buffers for 1,045 and 1,284 endpoints. The flow took 6,515 s on a
machine at a load of about 20 (26 minutes of it in macro placement), and
detailed routing peaked at 5.5 GB. Its routed netlist, which the flow
wrote before the final report, was proved equal to its RTL in 498 s
(``make pnr-equiv``, run by hand because ``make pnr-unit`` stops when the
flow fails), with the 17 macros compared at their pins and a peak of
5.7 GB.

The second run, at 1398cd7, gave the macro placer ``-use_full_halo``, so
that every side of a register file kept its 10 um halo. The outstanding
manager had meanwhile gained the payload write ports (``pay_wr_valid_i``,
``pay_wr_pid_i``), so its top was written again
and synthesis gave 190,591 cells, 28 more than before. The macro placer
took 556 s instead of 26 minutes and set the 17 register files along the
bottom edge and the two side edges, at least 20 um apart. Timing again
closed before routing (tree 254 ps to 578 ps, +145 ps and +114 ps of setup
at WC after the clock tree and after global routing, 1,502 and 4,151 hold
buffers), but global routing ended with 14,228 gcell edges over their
capacity. The detailed router left 1,760 violations (591 metal spacing on
M4 and 329 dead ends among them) and unrouted nets, and the flow stopped
there after 2,941 s, with a peak of 6.0 GB in detailed routing. Most of the
violations sat at the pin edges of three register files, two on the
bottom edge (x = 222 um to 263 um) and one on the right edge (x = 381 um,
y = 72 um to 106 um), where the router again named pins hemmed in by
obstructions or supply wires. The equivalence check was not run on this
run.

In the third and fourth runs the macro placer no longer places the
register files. ``syn/pnr/mtt_mshr_macros.tcl``, which the flow sources as
``MACRO_PLACEMENT_TCL`` for this unit alone (``syn/pnr/config.mk``), sets
them in two rows in the middle of the core, the eight files of the line
RAM in one and the nine of the payload RAM in the other, 80 um apart. Each
file keeps R0, with its pins facing west into the gap before it, and the
nearest one is 68 um from the die edge. The macro placer then finds every
macro fixed and leaves them. The RTL of both runs is that of 560ad4c,
which computes the payload RAM's write index once, and synthesis gave the
same 190,591 cells as at 1398cd7.

The third run, at d606c6f, set the files 32 um apart in each row. Timing
closed up to routing (tree 270 ps to 663 ps, reference pin
``u_unit.spill_pid_q[0]``, +154 ps and +111 ps of setup at WC after the
clock tree and after global routing, 832 and 3,730 hold buffers), and
global routing ended with 9,366 tracks of overflow on 8,839 gcell edges,
the worst at the bottom edge near x = 141 um. The detailed router stopped
after five rounds with 1,795 violations (850 metal spacing, 374 shorts and
260 end-of-line keep-out on M4 among them) and unrouted nets, so there is
no routed netlist and the equivalence check was not run. The flow took
753 s, the whole ``make pnr-unit`` 781 s, and detailed routing peaked at
6.2 GB.

The violations point at the pins themselves. 1,643 of them sat at the pin
edges of five register files, 304 to 349 at each, and the other twelve
files had 0 to 11 each. The pins of ``fakeregfile_128x64`` are 24 nm
squares on M4 along the west edge, 24 nm from the macro's own M4 supply
bars, and the M5 tracks run every 48 nm. The 32 um pitch is not a multiple
of 48 nm, so every third file had an M5 track through the middle of its
pins, six files in all, and the five files above are five of those six.
There the router can drop a via straight onto a pin, and the via's M4 pad
comes within 13 nm of the supply bar. At the other eleven files the
nearest tracks pass 28 nm or 44 nm east of the pins' west edge, and the
pins are reached along M4 from the west. The macro positions of the first
two runs were not kept, so we could not check whether their worst files
lay the same way.

The fourth run, at a4489e4, puts every west edge 12 nm past an M5 track,
so the pins lie between two tracks, and halfway between two pairs of M5
supply stripes, which come every 5.4 um. The files are 32.4 um apart (six
stripe pitches), so all of them see the same tracks and stripes, and none
moved by more than 4 um. This run missed before detailed routing. Global
placement ended at iteration 238, after two routing estimates, the last
with the worst 1% of the die at 1.56 times the target, where the third run
had gone on through six estimates to 1.11 at iteration 457. Global routing
then stopped with 218,448 tracks of overflow on 147,650 gcell edges and
24% of the die over capacity, the worst near the right edge at (388.7 um,
180.1 um). Up to there timing closed (tree 275 ps to 666 ps, +138 ps of
setup at WC after the clock tree, 845 hold buffers). The flow took 363 s,
the whole ``make pnr-unit`` 392 s, and the clock tree step peaked at
3.8 GB. There is no routed netlist, and the equivalence check was not run.
Both runs had three cores (``PNR_CORES=3``) on a machine at a load of 3 to
9.

So the unit still misses, and the pin alignment of the fourth run never
reached the detailed router. The two placements differ by under 4 um in
the macros but took very different courses in global placement, so a run
with the same macro placement and more room for routes (a lower placement
density or a larger core) is the next one to make.

QPC tag is the tag pipeline ``sb_tag_pipe`` (with ``sb_s3_resolve``,
``sb_pipe_tail`` and the way state ``sb_way_state``) together with the
array wrapper ``sb_array``, the replacement ``sb_replace`` and the
scrubber ``sb_scrubber``. Its top, ``syn/pnr/tops/sb_pnr_qpc_tag.sv``, is
written by hand. It wires the four modules to each other as ``sb_cache``
does and makes every other port of theirs a port of the top. The scrubber
is in because it shares the tag RAM's read port with the pipeline
(``sb_cache`` muxes the read enable and set between the two) and trades
about twenty signals with the pipeline and the array. Left out, those nets
would have become ports and the mux would have sat in the top. The
replacement is small and talks only to the pipeline. The scrubber's inputs
from the write queue and the front end are ports (``dwq_count_i``,
``scrub_slot_block_i``, ``scrub_idle_i``, ``scrub_take_block_i``).

Synthesis at 7fec6e8 gave 233,997 cells, 28,061 registers, 72
``fakeram7_256x256`` and 8 ``fakeregfile_128x64`` macros and 33,687 pins.
The macros take 203,000 um2 of the 231,227 um2, so the core is sized at
30% for them and their halos (885 um square), and the edge has room for
the pins. The netlist is -597 ps before buffering, from ``lock_lines_i``
through the S3 resolution to the address of the data bank macros (27
cells, and -513 ps to their chip enable), and the layout estimate meets
the clock by 29 ps. This is the group "S3 to data bank address" of the
engine netlist (-878 ps there at 4ccd266, from the lock table's
``held_q``, see S3 record set and the write queue's read address), here
starting at the port that carries the lock records.

The clock tree reaches the registers and macros between 724 ps and
1,082 ps, with the macros at the early end. The reference pin of the port
delays is the first clock pin that the timer lists, and here that is a
macro's (``u_array.g_bank[0].u_bank.g_macros.g_row[0].g_column[0].g_256.u_macro/clk``),
not a register's, so the ports are timed against a clock up to about
400 ps earlier than most of the registers see. After the clock tree,
setup repair left the worst slack at WC at -1,693 ps with 17,238
endpoints below its 20 ps margin. Hold repair found 21,445 endpoints and
stopped at its buffer limit after 80,001 buffers, with -331 ps of hold at
WC left on the inputs from ``grant_data_i`` into
``u_tag_pipe.s1_data_q``. At BC the worst hold slack was then +77 ps.

The worst setup paths after the clock tree are paths of the RTL, and each
crosses a bank whose line is spread over 18 macros of the 885 um die:

==========================================  ===========================  ========  ===============================
Start                                       End                          Slack WC  Cells (logic, buffers)
==========================================  ===========================  ========  ===============================
``u_array.g_bank[2]`` row select            ``retry_resolve_keep_o``     -1,693    77 (about 18, 59)
``u_array.g_bank[0]`` row select            ``u_scrubber.push_data_o``   -1,552    110 (about 29, 81)
``lock_lines_i[123]``                       bank 0 macro ``addr_in[0]``  -1,094    65 (about 30, 35)
``lock_lines_i``                            bank 0 macro ``ce_in``       -1,203    not counted
==========================================  ===========================  ========  ===============================

The row select is ``rd_row_q`` of the RAM wrapper (``syn/ram/sb_ram_1rw.sv``),
which picks one of the bank's two macro rows for all 2,048 bits of the line
and reaches them through about 1.5 ns of buffers. The first path then runs
through the SECDED decode of the line and the S4 flags to the retry
queue's resolve output, and the second through the decode flags that pick
the way the scrubber corrects and the 2,048-bit way select into its push
data. The first two rows are from the flow's report after the clock tree.
The last two are from our own timing of the same database in the router
(WC libraries only, parasitics estimated from placement), because the
flow reports only the worst path. So the S3 control word to the data bank
address, the known netlist miss, does not close in this layout. It takes
about 1.4 ns of logic from the port and 1.7 ns of buffers on the address
net to the macros.

After global routing, repair brought the worst setup slack at WC to
-1,093 ps, still at ``retry_resolve_keep_o`` with 15,933 endpoints short,
and cleared hold with 62,421 more buffers (+6 ps at the end of that step).
That step took 1,594 s and peaked at 7.1 GB, the clock tree step 1,886 s
and 4.8 GB. The detailed router then stopped after four rounds with 336
violations (161 metal spacing and 81 shorts on M4 among them) and left
nets unrouted, so the flow ended there, after 5,831 s, with no final
report and no routed netlist. The equivalence check was therefore not
run. The router again names pins hemmed in by obstructions or supply wires
(most of them at x = 298 um). The unit misses on routing and on
setup. A second run with another core setting would not mend the setup
paths above, which belong to the RTL, and there was no time for one.

The second run, at 05a9c7a, took the reference pin from the first register
that is not a memory (see above). Synthesis gave the same netlist as at
7fec6e8, and the reference became the row select of bank 0
(``u_array.g_bank[0].u_bank.g_macros.rd_row_q``). The tree reached the
registers and macros between 731 ps and 1,105 ps. After the clock tree,
setup repair left -1,404 ps at WC with 15,994 endpoints short, the worst
now at ``u_scrubber.push_data_o``, and hold repair found 7,636 endpoints
and finished with 21,560 buffers, well inside its limit. After global
routing setup stood at -707 ps (``ecc_data_valid_o``, 8,690 endpoints) and
hold repair added 20,920 buffers for 3,355 endpoints, so the hold buffers
fell from 142,496 to 42,480 and the setup miss shrank by about 390 ps. The
detailed router completed this time but left 329 violations (151 metal
spacing and 81 shorts on M4 among them), again at pins hemmed in by
obstructions or supply wires near x = 298 um, and the final report refused
to extract parasitics from a layout with 80 shorts. There are therefore no
sign-off slacks. The flow took 2,396 s and peaked at 6.2 GB in global
routing. The flow wrote its routed netlist before the final report, and
``make pnr-equiv``, run by hand, proved it equal to its RTL in 740 s with
the 80 macros compared at their pins (peak 5.4 GB). The check reads the
netlist, so the shorts of the layout are outside it. The unit still misses
on routing and on setup, and the routing faults at x = 298 um do not depend
on the port constraints.

The tag pipeline's RTL is being changed so that the data bank controls come
from registers, and its next layout will take a new floorplan, which was
made on the present netlist (48f0eaf, the same netlist as at 7fec6e8). It
has been run only as far as global placement and not through routing, so
it has no timing, routing or equivalence figures yet. The macros are no
longer left to the macro placer. ``syn/pnr/qpc_tag_macros.tcl`` places them
(the flow's ``MACRO_PLACEMENT_TCL``), and ``syn/pnr/config.mk`` gives the
die outright in place of the 30% core.

Each column of the data banks, a 256-bit slice of the 2,304-bit coded line
(about three and a half granules), gets a vertical channel 27 um wide, and
the column's eight macros face it. Row 0 of each bank sits on the left,
mirrored so that its pins are on its right edge, and row 1 on the right.
Both rows of a bank are at the same height, so the read pin and the write
pin of one bit face each other across the channel on the same M4 track. The
four banks take four levels, banks 0 and 1 below a band 70 um high across
the middle of the die and banks 2 and 3 above it. The lower two are
flipped, so that the read ports of all four banks face the band. The row
select, the SECDED decoders and the way select of a granule range can then
stay in their own channel, next to the macros that feed them. The columns
run left to right in order, so a granule split between two columns has its
parts in neighbouring channels. The eight tag RAM register files sit in the
middle of the band, in four pairs that each face a 21.6 um channel. No pin
edge faces another macro or the die edge. Every pin edge lies halfway
between two pairs of M5 power straps (2.5 um from the nearest strap),
because a strap over a pin edge takes away the pins' vias to M5. The script
finds each macro by the bank, row and column in its name, so registers added
to the unit do not disturb it, and it stops on a macro that it cannot
place.

=============  ==================================================================
Part           Size
=============  ==================================================================
Die            918.54 um x 461.16 um, core 2.16 um inside it
Column         97.2 um: two 33.25 um macros, a 27 um channel, 3.7 um to the next
Bank level     84 um, 3.6 um apart within each half
Band           70 um, with the tag RAM pairs at a 43.2 um pitch in its middle
Margins        about 22 um from the macros to the core edge on every side
Halos          6 um beside the pin edges, 2 um above and below the macros
=============  ==================================================================

These are the sizes of the first floorplan. Since f3799b0 the band is
120 um and the die 511.38 um high (QPC tag, the run at f3799b0 below).

The die is worked out from these sizes, 871.1 um of columns across and
413.2 um of banks and band up, plus the margins for cells and pins. That is
424,000 um2, against 783,000 um2 for the 885 um square. The 2,759 um edge
has about 57,000 pin slots on M4 and M5 for the 33,687 pins, and 178,800
um2 of rows remain outside the macros for the 27,900 um2 of cells that
synthesis gives.

The halos are set with ``PNR_MACRO_HALO_qpc_tag``. A first trial at
29272bc kept the stock 10 um on every side, which left the cells 7 um of
each channel. Global placement packed 900 to 1,800 um2 into each of those
2,400 um2 strips, and ended with 40,541 um2 of cells and 10.3 m of wire
(HPWL). With 6 um at the pin edges and 2 um elsewhere it ended with
38,102 um2 and 7.3 m.

The trial at 48f0eaf ran the flow to global placement (``make pnr-layout
UNIT=qpc_tag PNR_FLOW_TARGET=3_3_place_gp``, 328 s on two cores), and we
looked at pictures of the floorplan and of the placement (``read_def`` and
``save_image`` in OpenROAD). The macro placement step put all 80 macros
where the script placed them and left none to the macro placer. Tap cells
and the power grid went in without an error, and the power grid's one
warning is that its grid for rotated macros found none, which is right.
The pin placer put 23,554 pins on the top and bottom edges (M5) and 10,133
on the sides (M4). Global placement, with 29,520 port buffers added, ended
at an overflow of 0.099 with the cells below.

=============  ==========  ====================================================
Region         Cells       Note
=============  ==========  ====================================================
Channels       15,572 um2  566 to 2,840 um2 each
Band           14,474 um2  8,393, 5,042 and 1,040 um2 from left to right thirds
Margins        8,057 um2   2,291 top, 2,586 bottom, 3,180 on the sides
=============  ==========  ====================================================

The cells lean to the left. Channels 1 to 3 hold about 2,600 um2 or more
each and channels 5 to 8 between 566 and 1,148 um2, and the band's right
third is nearly empty. The worst setup slack at WC after global placement
is -1,350 ps, from ``u_tag_pipe.s3_ctl_q[15]`` to the way state
(``u_way_state.state_q[114][4]``), before the flow's repair steps, so it
says little about the layout.

The RTL has since changed as planned. Every data bank macro now takes its
address, chip enable and write enable from registers inside the RAM
wrapper, one copy per macro column, the bank reads are picked at S2
(``sb_bank_pick``), and the decisions on a line's error flags are made one
stage later. The macros are now named by column before row
(``g_column[c].g_row[r]``), and the placement script finds them by those
names. Synthesis at ee40111 gave 204,492 cells, 30,815 registers and 33,710
pins. The netlist is -114 ps before buffering, from ``lock_lines_i`` to
``retry_resolve_keep_o`` (28 cells), and the layout estimate meets the
clock by 35 ps. No data bank macro is among the end points of the 20
worst pairs.

The first layout of the new RTL, at fd0ac84, stopped in detailed placement
after 356 s, because the placement check found 756 fixed end caps under a
placement blockage. The flow's tap step cuts the rows 2 um from each side
of a macro (the platform's ``MACRO_ROWS_HALO_X``) and puts an end cap at
both ends of every piece of row. Behind each of the three inner pairs of
tag RAM register files the gap is 4.88 um wide, so on every row beside the
files a piece about 0.8 um long was left in the gap, with its two end caps
and no tap. The script had put a blockage over each gap to keep cells out of
those pieces, and the end caps of the 126 rows under it were the 756 that
the check refused (two caps, 126 rows, three gaps). The trial of the
floorplan had stopped at global placement, before that check.

From ee40111 the rows of this unit stop 3 um from a macro's side
(``PNR_MACRO_ROWS_HALO_X_qpc_tag`` in ``syn/pnr/config.mk``). The two cuts
then overlap in the 4.88 um gaps and leave no row there, so the blockage is
gone, and the script stops if a gap behind two macros is wide enough to
keep a row. The gaps behind the bank columns are 3.7 um wide and never kept
one. In the channels the rows lose 1 um at each macro side, which lies
inside the 6 um halos. The end caps there sit under the soft blockages that
the halos make, and the placement check accepts those. A run to detailed
placement (``make pnr-layout UNIT=qpc_tag PNR_FLOW_TARGET=3_5_place_dp``,
480 s) then placed every cell with no violation.

The second layout of the new RTL, ``make pnr-unit UNIT=qpc_tag
PNR_CORES=3`` at ee40111, misses on routing and on setup (second table).
The clock tree reaches the registers and macros between 593 ps and
1,033 ps, and the reference pin of the port delays is one of the new column
registers (``u_array.g_bank[0].u_bank.g_macros.g_column[0].ce_q[0]``).
Repair left these worst setup paths at WC, the first of each step overall
and the second between registers:

====================  ============================  ==================================  ========
Step                  Start                         End                                 Slack WC
====================  ============================  ==================================  ========
After the clock tree  ``inst_line_i[1]``            ``bank_rd_o[3]``                    -506.1
After the clock tree  ``u_tag_pipe.s2_ctl_q[18]``   bank 3, column 7, ``ce_q[1]``       -19.0
After global routing  ``inst_line_i[6]``            ``bank_rd_o[3]``                    -633.5
After global routing  ``u_tag_pipe.s3_ctl_q[18]``   bank 3, column 8, ``word_q[2]``     -188.8
====================  ============================  ==================================  ========

After the clock tree the total negative slack was -14,539 ps and repair
counted 242 endpoints that missed, and after global routing -40,619 ps and
730. Hold repair found 9,101 endpoints after the clock tree and 10,612
after global routing, and inserted 18,643 and 36,212 buffers. The worst
hold slack at BC after global routing was +20.0 ps (``inst_data_i[1746]``
to ``dwq_inst_data_o[1746]``), and the setup skew grew from 432 ps to
516 ps.

The worst path runs from port to port, so it has the 1,200 ps that the two
port budgets leave. ``inst_line_i`` is the outstanding manager's install
line. The way state takes its set for the install, the bank pick counts the
installed way as wanted, and the bank reads (``bank_rd_o``) leave the unit
for the write queue's drain choice. After global routing the path takes
1,774 ps through 38 cells, 21 of them logic, 16 repeaters and the output
buffer. Its input pin is on the bottom edge near x = 290 um and its output
pin on the top edge near x = 275 um. On the way it climbs to the band, runs
east to x = 453 um and back, and crosses the upper half, about 900 um of
wire. In synthesis the path was not among the 20 worst pairs. The paths
between registers end at the column registers of bank 3's columns 7 and 8,
which sit in the top margin above column 7's channel, about 500 um across
and 200 um up from ``s3_ctl_q[18]`` in the band.

Global routing ended with 8,636 tracks over the adjusted capacity on 8,488
gcell edges. The detailed router stopped after six rounds with 2,587
violations (1,446 metal spacing, 358 end-of-line keep-out, 347 end-of-line
spacing, 264 shorts, 164 corner spacing and 8 cut spacing, nearly all on
M4). All but four of them lie within 0.1 um of the pin edge of one of the
eight tag RAM register files and the other four within 3 um, 230 to 430 at
each file, and the 72 data bank macros have none. The final report then
refused to extract parasitics from a layout with 230 faults, so there are
no sign-off slacks. The flow wrote its routed netlist before the final
report, and ``make pnr-equiv``, run by hand, proved it equal to its RTL in
699 s with the 80 macros compared at their pins (peak 6.0 GB). The flow
took 1,626 s and the whole ``make pnr-unit`` 1,704 s up to its stop after
the layout (2,466 s of CPU, peak 6.5 GB, of which detailed routing
6.4 GB), on a machine at a load of 11 to 25.

The register files have their pins 24 nm from their own M4 supply bars, as
in MTT's outstanding manager (MTT MSHR above), and the script had put every
pin column on an M5 track. The router's metal at the pins came within
13 nm of the bars, which is the pattern of the third MTT MSHR run, where
the files with a track through their pins had over 300 violations each. The
banks' pins sit on tracks as well and routed clean. From 50ccb97 the script
puts the register files' pins halfway between two M5 tracks, 24 nm from
where they were, and leaves the banks as they are. As a check, the
detailed router was run by hand on this run's global routes with the eight
files moved by 24 nm, and it ended with no violation after seven rounds
(75,359 after the first). That check is not a layout run, since the files
moved after global routing and no timing or extraction followed.

A third run from 50ccb97 may therefore route clean, but it would still
miss setup on the port path and on the paths into the far column
registers, which the change of rows and pins does not touch. The port path
could gain from pins placed nearer the band, which was not tried. No third
run has been made.

Three more runs of the tag pipeline (second table, rows at 06a1b97,
983073d and 6d42ae7) went after the port path that missed at 83d1f4b and
the groups behind it. The RTL changed in four places, each keeping every
port's behaviour:

* ``sb_bank_pick`` picks each way's bank read without the way that an
  install fills in the same cycle. That way is fill-pending until the edge
  and never live, so the read does not change (``a_install_not_read``). In
  the tag unit laid out alone the install no longer reaches ``bank_rd_o`` or
  the bank column registers. Inside the engine it still does, through the
  write queue's probe (Design review, b7).
* ``sb_array`` keeps a copy of the S4 bank register for each 256-bit column
  of the bank word (``g_read_column[c].rd_bank_q``, kept apart in
  synthesis), so each column selects its bank locally.
* From 7e442d1 the way states hand the bank pick the ways of the S2 set
  that the install puts into the write queue, with the install's tag loss
  looked up in the row of the S2 set (``s2_inst_o``, checked against the
  install outputs by ``a_s2_install``). In the tag unit laid out alone the
  hold outputs no longer wait for the 512-set lookup by the install's own
  line. Inside the engine the lookup still reaches them through the write
  queue's probe (Design review, b7).
* From 7eafdf6 each lock record's tag is compared with the S3 line beside
  its set compare at S3, and only the outcome is picked by way
  (``rec_match``, checked against the earlier form by ``a_record_match``).
  After it, synthesis (``make pnr-synth UNIT=qpc_tag``) no longer lists the
  lock records among its 20 worst pairs (-157.0 ps at 983073d). Its worst
  pair at 6d42ae7 is the scrubber's stage register through the tag loss to
  ``dwq_inst_valid_o`` (-201.4 ps before buffering).

The layout settings tried three pin groups (``syn/pnr/qpc_tag_pins.tcl``)
and two higher hold aims. The table gives the worst setup slack at WC of
each group of paths, taken as the worst path to each end point, from our
own timing of the runs' databases in the router: after the clock tree with
parasitics estimated from placement, and for 06a1b97 also on the final
extraction. A dash means no end point of the group missed.

=================================================  ===============  ========  ========  ========
Start and end                                      06a1b97 final    06a1b97   983073d   6d42ae7
=================================================  ===============  ========  ========  ========
``inst_line_i`` to ``dwq_probe_hold_o``            -499.6           -504.7    -         -
``inst_line_i`` to ``dwq_inst_valid_o``            -466.7           -431.4    -285.2    -238.6
``lock_lines_i`` to the S3 outcome outputs         -374.6 (63)      -404.5    -315.8    -262.3
``lock_lines_i`` to ``bank_rd_o``                  -                -179.0    -65.6     -37.6
tag RAM row select to ``bank_rd_o``                -246.4           -         -         -
``s3_ctl_q`` to ``cmd_wait_ways_o``                -146.1           -189.9    -         -
bank registers of S4 to ``unlock_rel_line_o``      -116.5           -8.8      -44.6     -
scrubber set to ``dwq_probe_hold_o``               -                -         -54.8     -62.8
End points that missed                             84               82        113       72
=================================================  ===============  ========  ========  ========

The groups from ``s3_ctl_q`` into the way states (``state_q``, ``mark_q``)
did not miss in any of these runs. The run at 06a1b97 put the install,
probe, bank read and S3 command ports (239 pins) in the middle of the top
edge, with the hold repair aiming 20 ps past zero. It routed all 375,231
nets with no violation, but missed setup at WC by 499.6 ps and hold at BC
by 5.4 ps, from ``s5_single_q[31]`` to ``ecc_data_single_o[31]``, whose
register sees the clock 70 ps before the reference pin. It was stopped in
its equivalence check after the layout, so its routed netlist was not
checked. The flow took 2,422 s.

The run at 983073d put every port that meets the S3 resolution (672
pins) in the middle of the top edge and the line outputs
``unlock_rel_line_o`` and ``wb_vdata_o`` below the bank column of their
granule, with a 40 ps hold aim. Global routing ended with 36,958 tracks
over capacity, against 17,955 at 06a1b97, and repair after it stood at
-676.6 ps (``dwq_inst_valid_o``) after its first setup pass, with 43,139
hold buffers added. We stopped it there. The run at 6d42ae7 had the lock
compare, the same middle group, the install's narrow ports on the top edge
above the way states (which placement puts in the left half of the band),
the line outputs back with the pin placer, and a 30 ps hold aim. It
reached -262.3 ps after the clock tree, the best figure of the three at
that step, but global routing failed with 97,007 tracks over capacity,
9.8% of the die above what detailed routing can fill and 147% near
(381 um, 252 um). In all three runs the tightest spot was the band just
left of the tag RAM, and it grew with the pin group and the hold buffers
(25,464, 38,205 and 37,076 after the clock tree).

So the tag pipeline still misses. What is left after the clock tree is
logic more than wire. The lock records reach the S3 outcome outputs
through about 40 cells (1,408 ps where the port budgets leave 1,146 ps
between the two clock arrivals of the reference pin), and
``dwq_inst_valid_o`` depends on the install's loss, looked up by the
install's own line among the 2,048 ways, within the same 1,200 ps. Both
need RTL that settles the outcome in fewer levels, which was not written.
The layout settings are back to the pin group and hold aim of 06a1b97, the
last that routed.

That combination was laid out at 211fbcc in the full ``make pnr`` run, and
its flow failed in global routing (GRT-0116), with 12.6% of the die above
what detailed routing can fill and 154% at the tightest spot, near
(279.3, 197.2) um. A second run of ``make pnr-unit UNIT=qpc_tag
PNR_CORES=6`` at 211fbcc failed the same way. Neither run has a routed
netlist, sign-off figures or an equivalence check. Before it, the best full figure
of the unit was the run at 06a1b97, which routed all 375,231 nets with no
violation but missed setup at WC by 499.6 ps and hold at BC by 5.4 ps, and
whose routed netlist was not checked for equivalence.

The band holds the tag pipeline and its way states beside the tag RAM, and
both failures were at the bottom of the band just left of the tag RAM. From
f3799b0 the band is 120 um high and the die 918.54 um by 511.38 um (core
2.16 um inside it), with the RTL of 211fbcc and every other setting as
before. The pin placer then has 59,460 slots for the 34,052 pins. Its
layout (``make pnr-unit UNIT=qpc_tag PNR_CORES=4``) passed global routing
with 1.1% of the die above 100% and 108% at the tightest spot, still in the
band, and is the present figure of the unit:

==========  =======  =======  ======  ==========  ==================  ===  ========  =======  ========  =======  ===========  ======  ========
Unit        Commit   Cells    Macros  Area (um2)  Routed nets         DRC  Setup WC  Hold BC  Setup BC  Hold WC  Equivalence  Result  Time (s)
==========  =======  =======  ======  ==========  ==================  ===  ========  =======  ========  =======  ===========  ======  ========
QPC tag     f3799b0  341,666  80      243,473.6   378,712 of 378,712  0    -174.7    +9.0     +457.5    +17.1    equal        miss    1,218
==========  =======  =======  ======  ==========  ==================  ===  ========  =======  ========  =======  ===========  ======  ========

After the clock tree the worst setup slack at WC was -275.3 ps on 67
endpoints, and after global routing -287.6 ps, both from ``inst_line_i``
to ``dwq_inst_valid_o``. At sign-off the total negative slack at WC is
-1,266.8 ps and the worst path is the same one (``inst_line_i[6]``), a
port-to-port path with the 1,200 ps that the two port budgets leave. It
runs through the lookup of the install's tag loss among the 2,048 ways.
Taking the lookup off that path needs RTL that looks the loss up a cycle
ahead of the install, which was not written. Hold passes at both corners.
The flow peaked at 7.0 GB in detailed routing, and the routed netlist was
proved equal to its RTL in 401 s (``make pnr-equiv UNIT=qpc_tag``). No other
layout depends on the band, so none was run again for it.

QPC at the reduced size (353,951 cells, 62,535 registers, 410 macros and
55,263 pins in synthesis, netlist -1,930 ps from the retry queue's push slot
to the line RAM, which at eight PIDs is built from flops) was routed without
a violation but misses both setup (-558 ps at WC) and hold (-398 ps at BC). The
first run, at 23f2d76, was killed (signal 9) in global placement at a peak
of 4.8 GB, while other jobs had filled the machine's memory. The second
run, at 30556c4, placed the unit and built its clock tree, and then hold
repair found 44,333 endpoints below the 20 ps hold margin. It stopped at
its buffer limit after 127,798 hold buffers, and again after 152,835 more
following global routing, where 20,902 endpoints still missed hold and the
worst setup slack had fallen to -745 ps (-936 ps after the clock tree).
The two repairs inserted 280,633 hold buffers, and the routed unit has
826,629 cells.
Global routing started with 644,453 tracks of overflow. The worst hold
path in the report after global routing runs from the input port
``req_i[2600]`` (50 ps minimum input delay) through three cells into
``u_tag_pipe.s1_data_q[260]``, whose clock pin sees the edge 960 ps after
the clock port does, through a tree of about twenty levels on a die some 750 um wide, and misses
by 790 ps. The clock skew between registers reaches 562 ps as well. The
input delays are taken against the clock at the port, which suits a small
unit, whose tree is short, but not one of this size, where the launching
registers of the neighbours would sit on the same deep tree. Only the
reported paths were read, so it was not checked that the other endpoints
are of this kind too, though QPC has 55,263 pins. The constraints now take
the ports against the tree (see above), but the reduced QPC engine was not
run again under them. We count it as a miss after these two runs. Its routed netlist, hold
buffers included, was still proved equal to its RTL, with the 410 macros
compared at their pins (327 s).

A third run, at e608dee under the present constraints (352,000 cells, 410
macros, 55,644 pins, 25% core on a die of about 766 um, pins on M4 and M5
in 87% of the 63,724 slots), failed in global routing (GRT-0116, 962 nets
over 610 tracks at the left edge, overflow 1,964). After its clock tree the
worst setup slack at WC was -1,041.6 ps with 2,732 endpoints short. Most
of them (974) ran from ``req_i`` to ``u_tag_pipe.s1_data_q``, because the
grant select of a line bit takes that bit from every requester, and the
pin placer had spread those pins around the edge. The others came from
``weight_i`` and ``scrub_interval_i`` into S1, from ``s3_ctl_q`` to the
outstanding manager's payload RAM, and from ``rst_ni`` to the reset of a
bank column's ``ce_q`` (-152 ps).

We then grouped the pins by line byte (``syn/pnr/qpc_pins.tcl``, sourced
before pin placement). Byte n of every request, unlock request and
response, with mask bit n of every request, has one region of the edge,
and the 256 regions run clockwise from the right end of an 80 um control
region in the middle of the top edge, which holds the request control
fields and the narrow ports. Bit i of an AXI beat goes with line bit
512 (i mod 4) + i, which spreads the AXI pins evenly. The pins take M4 to
M7 (``PNR_PIN_LAYERS_H_qpc`` and ``PNR_PIN_LAYERS_V_qpc``). In the runs
with a fence the macro placer kept the macros 45 um inside the die
(``PNR_MACRO_FENCE_qpc``, in the settings up to bdfb18a). All runs below are of the same netlist (352,398 cells, 65,948 registers,
137,253 um2), and were stopped at or probed after the stage named.

==========  ======================================  ===========  ===================  =========================
Die         Macros                                  Stage        Setup WC (ps)        Failing endpoints at WC
==========  ======================================  ===========  ===================  =========================
620 um      placer in fence                         global pl.   -1,189.4             7,322
620 um      placer in fence                         repair (1)   -856.9               6,332
620 um      script, ring by line column             global pl.   -997.8               not counted
620 um      script, ring by line column             repair (1)   -936.9               30,000 or more
620 um      placer in fence                         clock tree   -324.5               1,526
766 um      placer in fence                         global pl.   -2,131.4             not counted
766 um      placer in fence                         clock tree   -984.5               11,179
==========  ======================================  ===========  ===================  =========================

(1) Our probe of the global placement with the flow's first buffering
pass (``repair_design``) and no setup repair, which is the stage the flow
reaches next. The total negative slack there was -947,298 ps in the fence
and -10,348,646 ps in the ring.

On the 620 um die the pins take 62% of the 90,180 slots and the cells and
macros 36% of the core. We also tried a macro script there that put
column c of every 46-bit wide RAM beside the pins of line bits 46c to
46c + 45, in a ring 40 um inside the core, and the nine array columns in
a ring of blocks inside that. Its worst slack was a little better at
global placement but the total was ten times worse, because the response
FIFOs and the outstanding manager's line RAM followed their macros around
the whole ring, and their enables from ``u_tag_pipe.s3_ctl_q`` had to
reach all of it. The script was dropped, and the full run on the 620 um
die (``make pnr-unit UNIT=qpc`` at c2259cb) used the fence. It placed with
-324.5 ps of setup at WC after the clock tree (total -241,428 ps), the
hold slack met at both corners (+29.5 ps at WC, +20.1 ps at BC) with 1,972
hold buffers, and the tree reached its sinks between 552 ps and 999 ps.
The failing endpoints after the tree were:

==============================================  ==========================================  =========  ==========
Start                                           End                                         Endpoints  Worst (ps)
==============================================  ==========================================  =========  ==========
``scrub_interval_i``                            ``u_tag_pipe.s1_mask_q``                    212        -324.5
``u_tag_pipe.s3_ctl_q``                         array bank column ``word_q``                69         -298.8
``req_i``                                       ``u_tag_pipe.s1_data_q``                    973        -291.8
``scrub_interval_i``                            ``u_tag_pipe.s1_data_q``                    200        -291.2
``scrub_interval_i``                            ``unlock_ready_o``                          4          -245.0
``req_i``                                       ``u_tag_pipe.s1_mask_q``                    24         -233.0
``req_i``                                       ``req_ready_o``                             6          -197.3
``u_tag_pipe.s3_ctl_q``                         array, response router bank controls        31         -148.0
``u_rsp_router`` FIFO ``arrive_bank_q``         ``rsp_o``                                   8          -77.6
``u_tag_pipe.u_tail.s5_double_q``               ``rsp_o``                                   2          -26.6
==============================================  ==========================================  =========  ==========

``rst_ni`` no longer failed. Global routing then failed with congestion
over 44% of the die (GRT-0116, 1,175,556 tracks of overflow, up to 614%
near (96.9, 184.7) um, M6 at 86% of its tracks), so this run has no
routed netlist and no sign-off figures. The die was too small for the
wiring of the netlist, not for its pins. The flow took 3,069 s to the
failure and peaked at 6.3 GB.

The second full run (``make pnr-unit UNIT=qpc`` at bdfb18a) went back to
the 766 um die of e608dee, with the same pins and the fence 45 um inside
the die. The pins then take 50% of the 111,468 slots. It placed with
-984.5 ps of setup at WC after the clock tree (total -2,736,007 ps), the
tree reached its sinks between 732 ps and 1,167 ps, and hold met at both
corners with 3,755 hold buffers. Global routing failed again (GRT-0116):
30% of the die asked for more than the router can fill, up to 203% near
(345.4, 304.4) um in the middle of the macros, 1,299 gcell edges were
short of tracks at the end and the wires came to 33.8 m. The flow took
2,958 s to the failure and peaked at 6.1 GB, and neither run reached the
equivalence check or the summary. Its worst endpoints after the tree were:

==============================================  ==========================================  =========  ==========
Start                                           End                                         Endpoints  Worst (ps)
==============================================  ==========================================  =========  ==========
``scrub_interval_i``                            ``u_tag_pipe.s1_mask_q``, ``s1_data_q``     827        -984.5
``req_i``                                       ``u_tag_pipe.s1_mask_q``, ``s1_data_q``     1,218      -922.1
``pid_reserve_i``                               array bank controls, payload RAM data       1,050      -677.3
``u_tag_pipe.u_tail.s5_double_q``               ``rsp_o``                                   3,257      -655.2
``rst_ni``                                      ``u_tag_pipe.s1_data_q``                    219        -639.6
``u_rsp_router`` FIFO ``arrive_bank_q``         ``rsp_o``                                   461        -542.2
==============================================  ==========================================  =========  ==========

Neither run routed, so the reduced QPC engine stayed a miss. Against
e608dee, whose global routing overflowed by 1,964 at its left edge only,
the byte regions took the worst setup slack after the clock tree from
-1,041.6 ps to -984.5 ps on the same die, and to -324.5 ps on the smaller
one, but they made the routing far worse. Every line bit now runs from its
byte region on the edge to RAMs that the macro placer keeps together by
unit in the middle of the die, where the pin placer had put many pins near
their own logic.

We then ran global routing by hand (congestion allowed, 30 extra rounds)
on the two global placements of the 620 um die. With the fence it still
overflowed by 1,503,876 tracks with 280,383 gcell edges short after three
rounds, when we stopped it. With the macro ring it ended at 8,561 tracks,
no edge short, 0.7% of the die above what detailed routing can fill (116%
at most, near (566.6, 557.5) um), 41% of the tracks used and 12.6 m of
wire. That placement had neither the buffers of repair nor the clock tree,
so it is not a layout run. The settings now hold the ring and the 620 um
die (19fb564). The ring placement had the worse total setup slack before
repair (above), from the enables of ``s3_ctl_q`` that reach the response
FIFOs and the line RAM around the whole ring, so its timing after the
repair steps was not known until the run at 211fbcc below.

The paths that remain after the clock tree run from quasi-static inputs
(``scrub_interval_i``, ``pid_reserve_i``) and from the requests' control
fields through the arbiter and the grant select into S1, and from
``s3_ctl_q`` into the array bank controls. In the run on the 620 um die
the worst of them (``scrub_interval_i[2]`` to ``s1_mask_q[155]``) spent
about 560 ps in the scrub timer and the arbiter and about 900 ps in the
chain of inverters that carries the grant out to the line bits. An RTL change that
registered the scrub interval compare and the PID reserve count before
they reach the arbiter would take those inputs off the grant path. That
change was not made here, since the layout branch does not change RTL.

The first full run with the ring and the pins by line byte was the QPC job
of ``make pnr`` at 211fbcc, and it passes. It routed all 594,854 nets with
no violation, has +31.5 ps of setup at WC and +542.0 ps at BC, and +15.8 ps
of hold at WC and +9.5 ps at BC, both under the 20 ps that repair aims
for, though not negative. Its routed netlist was proved equal to its RTL.
The routed unit has 532,521 cells, and the flow took 2,192 s. Its worst
paths are not given here, so we cannot say which of the groups above came
closest to the clock.


SRQC and MPT are laid out at the reduced size of CQC. At that size their
configurations equal that of CQC but for the context type, so they differ
from it only in the request and response types and the context adapter.
Two earlier SRQC runs were stopped. The first, with the virtual clock, was
stopped after its clock tree step for the hold miss described above. The
second, with the reference pin at 0104491, was stopped after 38 minutes
still in global placement, while the machine ran at a load of about 30 on
eight cores with its memory full. At e450eaa both engines ran to the end
and pass (second table), SRQC in 1,020 s and MPT in 1,214 s beside other
jobs at a load of about 20. Neither needed much hold repair (below). In
both the worst setup path at WC runs from ``table_base_i[6]`` through the
adder of the context address to ``ar_addr_o`` (bits 55 and 39), a path from
input to output that has the 1,200 ps which the two port budgets leave. The
worst hold path at BC is a tag pipeline stage in SRQC (``s1_data_q[139]``
to ``s2_data_q[139]``) and the read enable of a response router bank in
MPT (``bank_re_q[0]`` to its register file).

CQC, MTT and the five units at full size were laid out again under the
present constraints, CQC at 1449b0d, whose RTL and layout sources are
those of e450eaa, and the others at e450eaa. Every one of them passes. The
CQC synthesis netlist is the same as that of SRQC, cell for cell, but for
the name of the top, so its layout came out the same as well, with the
same figures. The context type changes no gate at this size. Against the
runs under the earlier constraints, the worst setup slack at WC fell by
14 ps to 68 ps in the register block, prefetcher and AXI master, and rose
by 19 ps in CQC, 180 ps in the translation unit and 207 ps in MTT. The
worst hold slack at BC stayed between +17 ps and +37 ps. The RTL changed
between those runs and these (CQC went from 203,760 routed cells to
163,201), so the moves cannot be put down to the constraints alone. MTT's
worst setup path at WC is now the tag pipeline's ``s3_ctl_q[18]`` to the
address of a data bank macro. In the full-size units the worst setup paths
at WC start at ports (the register block's ``paddr_i`` to ``prdata_o``,
the AXI master's ``ar_valid_i[0]`` into its issue queue, and ``rst_ni`` to
an output in the prefetcher and the translation unit). Hold repair added
no buffer in the register block, prefetcher and AXI master, and one in the
translation unit.

The runs at e450eaa and 1449b0d took the reference pins below. Hold
buffers are those that repair added after the clock tree and after global
routing, and the equivalence time is that of ``make pnr-equiv``, which
comes on top of the layout's own.

==========  ================================================  ============  ================
Unit        Reference pin                                     Hold buffers  Equivalence (s)
==========  ================================================  ============  ================
SRQC        ``u_cache.count_data_double_q[0]$_DFF_PN0_/CLK``  191 + 763     312
MPT         ``u_cache.count_data_double_q[0]$_DFF_PN0_/CLK``  127 + 363     591
CQC         ``u_cache.count_data_double_q[0]$_DFF_PN0_/CLK``  191 + 763     348
MTT         ``u_cache.count_data_double_q[0]$_DFF_PN0_/CLK``  170 + 1,827   300
CSR         ``count_inc_q[0]$_DFF_PN0_/CLK``                  0             12
Prefetch    ``busy_q$_DFF_PN0_/CLK``                          0             3
AXI         ``b_resp_q[0]$_DFFE_PP_/CLK``                     0             6
Xlate       ``client_q[0]$_DFFE_PP_/CLK``                     1 + 0         31
==========  ================================================  ============  ================

The four engines were then laid out from the present tops in
``syn/pnr/tops/``, which take the body that the engine modules of
``sb_top`` share (``rtl/top/sb_cache_engine.svh``) and so connect every
port of the engine. The earlier tops left the maintenance outputs
unconnected, so synthesis removed the logic that drives only those
outputs. Every engine row above at e450eaa or 1449b0d, and the CQC and MTT
rows of the first table, come from those tops, and they stay as the
record of those runs. The RTL of the engines changed as well between
e450eaa and 933d0a7 (the write queue's one-hot candidates and drain rule,
the lock record set registered at S2), so the two sets of rows differ by
more than the tops.

CQC was started first, at 933d0a7, with the core utilization of 40% that
most units get (the 40% core below). It was placed and got its clock tree, but global routing ended with
35,690 overflows, up to 207% of the routing room near (125 um, 286 um), and
the flow stopped there after 1,635 s. Most of the shortage lay across a
strip 115 um wide at the left edge of the die, where the macro placer had
put seven macros, banks of the array among them, and 6,640 nets had to
cross that strip over 5,715 tracks. We take the cause to be the floorplan,
not the RTL or the constraints, so CQC and SRQC, whose netlists are the
same, now get a 30% core (``PNR_UTILIZATION_cqc`` and
``PNR_UTILIZATION_srqc`` in ``syn/pnr/config.mk``, from 911f81f). The SRQC
run at 933d0a7 on the 40% core was stopped in its clock tree step once CQC
had failed, because with the same netlist and settings we expected the same
congestion (the earlier CQC and SRQC runs came out identical). That was not
checked. MPT, whose netlist has 1,169 more cells, kept the 40% core at
first, at 911f81f. Its global routing finished, but left overflow near the
same place (2,344 in its report, against 93 for CQC on the 30% core). Its
detailed routing went from 25,456 violations to 923 in its first passes and
then started over several times, ending those starts at 109, 148, 56 and
51. We stopped it there, after 26 minutes of detailed routing and 3,165 s
of flow, where CQC on the 30% core took under four minutes for all of its
detailed routing, and MPT now gets the 30% core as well (bba3e4e).

On the 30% core, CQC and SRQC at 911f81f came out the same, figure for
figure, since their netlists are the same. With MTT at 933d0a7 on the 40%
core and MPT at bba3e4e on the 30% core, every run from the present tops
routed all its nets with no violation, meets setup at WC and hold at BC,
and has its routed netlist proved equal to its RTL, so all four engines
pass. Against the runs from the earlier tops, the worst setup slack at WC
fell from +221 ps to +180 ps in CQC and SRQC and from +345 ps to +319 ps
in MTT, and rose from +220 ps to +225 ps in MPT. The worst hold slack at BC
stayed between +17 ps and +21 ps. The worst setup path at WC now runs from
the scrub interval input ``scrub_interval_i[0]`` to a request ready output
(``req_ready_o[0]`` in CQC and SRQC through 29 cells, ``req_ready_o[7]`` in
MTT through 24), a path from input to output that has the 1,200 ps which
the two port budgets leave. In MPT the worst setup path is still the one
from ``table_base_i[6]`` through the adder of the context address to
``ar_addr_o`` (bit 62, 19 cells). The worst path between registers at WC
runs from the tag pipeline's ``s3_ctl_q`` to a data bank macro (+330 ps in
CQC and SRQC, +468 ps in MTT). The worst hold paths at BC are tag pipeline
stages (``s3_data_q[414]`` to ``u_tail.s4_data_q[414]`` in CQC and SRQC,
``s2_data_q[68]`` to ``s3_data_q[68]`` in MTT). Every run took
``u_cache.count_data_double_q[0]$_DFF_PN0_/CLK`` as its reference pin, and
the hold buffers, equivalence times, run times and peaks are below.

==========  =======  ====  ============  ================  ========  =======  =======  =========
Unit        Commit   Core  Hold buffers  Equivalence (s)   Flow (s)  Run (s)  CPU (s)  Peak (GB)
==========  =======  ====  ============  ================  ========  =======  =======  =========
CQC         933d0a7  40%   n/a           not run           1,635     1,734    1,520    2.2
CQC         911f81f  30%   155 + 1,167   378               1,589     2,097    2,329    3.9
CQC         db252dd  30%   123 + 948     155               523       710      891      3.7
SRQC        911f81f  30%   155 + 1,167   300               1,324     1,722    2,394    3.9
SRQC        c205312  30%   123 + 948     138               549       726      913      3.7
MPT         911f81f  40%   244 + 3,915   not run           3,165     n/a      n/a      4.2
MPT         bba3e4e  30%   159 + 159     221               1,149     1,467    2,382    3.9
MPT         e6ac5b0  30%   40 + 209      114               496       657      1,027    3.7
MTT         933d0a7  40%   58 + 51       507               1,316     1,920    1,676    3.1
MTT         2fc5eb2  40%   51 + 377      132               491       694      686      3.2
==========  =======  ====  ============  ================  ========  =======  =======  =========

Flow is the layout alone, as in the table above, and Run the whole ``make
pnr-unit`` (synthesis, constraints check, layout, equivalence and summary)
timed by ``/usr/bin/time -v``, with its user and system time as CPU and its
largest resident set as the peak. The stopped MPT run was not timed that
way, and its peak is that of its detailed routing. The peak of the CQC,
SRQC and MPT runs on the 30% core is their detailed routing, and that of
the CQC run on the 40% core its global routing. In MTT detailed routing
peaked at 2.7 GB, and the 3.1 GB came from another step of the run, which
was not singled out. Each run had two cores (``PNR_CORES=2``), beside other
layouts and syntheses that kept the machine's eight cores at a load of 12
to 26, so the times are longer than on an idle machine.

MTT was laid out at 2fc5eb2, whose RTL is that of fd0ac84, with the same
40% core. It passes with +339.3 ps of setup at WC and +18.2 ps of hold at
BC, which is under the 20 ps that repair aims for but not negative. The
worst setup path at WC again runs from the scrub interval input, now
``scrub_interval_i[1]`` through 36 cells to ``req_ready_o[0]``, and hold
repair inserted 51 and 377 buffers for 51 and 65 endpoints. The routed
netlist was proved equal in 132 s. Detailed routing peaked at 2.6 GB, and
the run's 3.2 GB came from another step, which was not singled out. The
machine ran at a load of about 11 to 16 beside this run.

CQC and SRQC were laid out at db252dd and c205312, whose RTL is that of
fd0ac84, on the 30% core. Their netlists are the same, and so are all their
figures. Both pass with +145.5 ps of setup at WC and +18.3 ps of hold at
BC. The worst setup path at WC is now one between registers, from the tag
pipeline's ``s3_ctl_q[16]`` through 63 cells into a data bank's address
register (``u_cache.u_array.g_bank[3].u_bank.g_macros.g_column[2].word_q[1]``),
and hold repair inserted 123 and 948 buffers for 94 and 82 endpoints. The
routed netlists were proved equal in 155 s and 138 s, and detailed routing
peaked at 3.7 GB in each. The two ran side by side at a load of about 15.

MPT was laid out at e6ac5b0, whose RTL is that of fd0ac84, on the 30%
core. It passes with +131.2 ps of setup at WC and +19.9 ps of hold at BC.
Its worst setup path at WC is still the one from ``table_base_i[6]``
through the adder of the context address to ``ar_addr_o`` (bit 57, 45
cells), and hold repair inserted 40 and 209 buffers for 36 and 12
endpoints. The routed netlist was proved equal in 114 s, and detailed
routing peaked at 3.7 GB, at a load of about 13 to 16.

Cells, area and macros are counted from the routed layout, without fill,
tap and decap cells. The synthesis figures below are from ``make pnr-synth
UNIT=NAME``, against the layout constraints.

==========  =========  =======  =========  ==========  ==============================================================  ======
Unit        Commit     Cells    Registers  Area (um2)  Macros                                                          Pins
==========  =========  =======  =========  ==========  ==============================================================  ======
CSR         4b1a1ef    8,729    2,016      1,461.4     none
Prefetch    bb323c3    4,702    515        497.9       none
Maint       4b1a1ef    3,097    756        459.3       none
AXI         bb323c3    6,483    1,265      926.8       none
Xlate       4b1a1ef    28,202   6,551      4,198.2     none
CQC         bb323c3    132,322  24,727     42,461.6    12 fakeram7_64x256, 49 fakeregfile_32x46, 2 fakeregfile_64x64
SRQC        0104491    127,811  24,744     42,221.3    12 fakeram7_64x256, 49 fakeregfile_32x46, 2 fakeregfile_64x64   15,519
SRQC        e450eaa    127,579  24,745     42,431.3    12 fakeram7_64x256, 49 fakeregfile_32x46, 2 fakeregfile_64x64   15,519
SRQC        911f81f    128,984  24,747     42,493.2    12 fakeram7_64x256, 49 fakeregfile_32x46, 2 fakeregfile_64x64   15,547
SRQC        c205312    124,832  25,477     41,543.6    12 fakeram7_64x256, 49 fakeregfile_32x46, 2 fakeregfile_64x64   15,547
MPT         e450eaa    129,560  25,249     42,775.8    12 fakeram7_64x256, 49 fakeregfile_32x46, 2 fakeregfile_64x64   15,519
MPT         bba3e4e    130,153  25,251     42,784.0    12 fakeram7_64x256, 49 fakeregfile_32x46, 2 fakeregfile_64x64   15,547
MPT         e6ac5b0    125,889  25,983     41,926.2    12 fakeram7_64x256, 49 fakeregfile_32x46, 2 fakeregfile_64x64   15,547
CQC         1449b0d    127,579  24,745     42,431.3    12 fakeram7_64x256, 49 fakeregfile_32x46, 2 fakeregfile_64x64   15,519
CQC         911f81f    128,984  24,747     42,493.2    12 fakeram7_64x256, 49 fakeregfile_32x46, 2 fakeregfile_64x64   15,547
CQC         db252dd    124,832  25,477     41,543.6    12 fakeram7_64x256, 49 fakeregfile_32x46, 2 fakeregfile_64x64   15,547
MTT         e450eaa    109,017  22,014     36,759.7    12 fakeram7_64x256, 19 fakeregfile_32x46, 2 fakeregfile_64x64   3,927
MTT         933d0a7    110,510  22,016     36,915.2    12 fakeram7_64x256, 19 fakeregfile_32x46, 2 fakeregfile_64x64   3,955
MTT         2fc5eb2    107,045  22,746     36,099.7    12 fakeram7_64x256, 19 fakeregfile_32x46, 2 fakeregfile_64x64   3,955
CSR         e450eaa    8,729    2,016      1,461.4     none
Prefetch    e450eaa    4,702    515        497.9       none
AXI         e450eaa    6,483    1,265      926.8       none                                                            5,145
Xlate       e450eaa    28,202   6,551      4,198.2     none
MTT         4476505    108,223  21,997     36,569.8    12 fakeram7_64x256, 19 fakeregfile_32x46, 2 fakeregfile_64x64
QPC         30556c4    353,951  62,535     138,700.7   36 fakeram7_64x256, 372 fakeregfile_32x46, 2 fakeregfile_64x64  55,263
QPC front   4a32a4f *  17,839   82         2,564.0     none                                                            40,052
QPC front   1a57c01    17,784   82         2,554.6     none                                                            40,052
QPC front   9b85681    17,784   82         2,554.6     none                                                            40,052
QPC front   71f633a    17,816   83         2,555.9     none                                                            40,058
QPC front   24d57d8    17,816   83         2,555.9     none                                                            40,058
QPC front   81f0e09    22,213   2,448      3,321.8     none
QPC MSHR    4a32a4f *  117,496  16,423     31,724.9    68 fakeregfile_64x64                                            12,429
QPC MSHR    2fd0ef4    117,346  16,423     31,702.4    68 fakeregfile_64x64                                            12,429
QPC MSHR    3e48146    117,850  16,423     31,738.0    68 fakeregfile_64x64                                            12,437
QPC router  4a32a4f *  97,739   13,496     25,190.4    135 fakeregfile_32x46                                           24,819
QPC router  e450eaa    96,739   13,496     25,160.3    135 fakeregfile_32x46                                           24,819
QPC router  2953c99    91,316   13,496     24,936.6    135 fakeregfile_32x46                                           24,820
QPC WB      0104491    11,541   2,380      5,398.3     45 fakeregfile_32x46                                            5,594
QPC WB      71f633a    11,985   2,387      5,420.9     45 fakeregfile_32x46                                            5,594
QPC DWQ     4a32a4f *  53,332   5,201      14,770.7    90 fakeregfile_32x46                                            15,650
QPC DWQ     e450eaa    55,867   5,223      15,003.3    90 fakeregfile_32x46                                            15,650
QPC DWQ     fd0ac84    57,286   5,411      15,187.7    90 fakeregfile_32x46                                            15,668
QPC retry   4a32a4f *  19,699   4,070      11,308.0    36 fakeregfile_64x64                                            4,905
QPC retry   e450eaa    19,824   4,070      11,312.5    36 fakeregfile_64x64                                            4,905
QPC retry   933d0a7    19,824   4,070      11,312.5    36 fakeregfile_64x64                                            4,905
QPC retry   fd0ac84    22,174   4,115      11,563.0    36 fakeregfile_64x64                                            4,905
QPC lock    0104491    1,024    168        158.2       none                                                            400
QPC lock    fd0ac84    1,024    168        158.2       none                                                            400
QPC tag     7fec6e8    233,997  28,061     231,227.2   72 fakeram7_256x256, 8 fakeregfile_128x64                       33,687
QPC tag     ee40111    204,492  30,815     227,887.4   72 fakeram7_256x256, 8 fakeregfile_128x64                       33,710
MTT MSHR    81f25a7    190,563  17,161     31,691.1    17 fakeregfile_128x64                                           5,246
MTT MSHR    d606c6f    190,591  17,161     31,694.8    17 fakeregfile_128x64                                           5,254
==========  =========  =======  =========  ==========  ==============================================================  ======

Rows marked * were synthesized from the working tree at b934f91 with the
QPC unit tops as they were then committed in 4a32a4f. The RTL is the same.
The rows at e450eaa and 1449b0d are the synthesis runs of the later
layouts in the second table. The SRQC synthesis netlist is -589 ps before
buffering and the layout estimate +65 ps at 0104491. At e450eaa the
netlists of SRQC and CQC are -850 ps and their estimates +12 ps, MPT is
-304 ps and +22 ps, and MTT -735 ps and +19 ps. In all four the worst path
runs from the tag pipeline's ``s3_ctl_q`` into the outstanding manager's
table and wake-up flags (``tail_q``, ``wake_pend_q``, 37 to 41 cells), and
layout repair closes it (second table). The engine rows at 933d0a7,
911f81f and bba3e4e are the synthesis runs of the layouts from the present
tops. The CQC synthesis at 933d0a7 and the MPT synthesis at 911f81f, whose
layouts did not finish, gave the same figures as the rows at 911f81f and
bba3e4e, since those commits differ only in the layout settings. There the
netlists of CQC and SRQC are again the same
cell for cell, at -424 ps before buffering with an estimate of +63 ps, MPT
is -455 ps and +21 ps, and MTT -414 ps and +33 ps, with the worst path
from ``s3_ctl_q`` into the same registers (33 to 37 cells). The present
tops have 28 more pins than the earlier ones, which are the maintenance
outputs (``maint_rsp_valid_o``, ``maint_rsp_again_o``, the 24 bits of
``maint_rsp_index_o``, ``maint_wb_busy_o`` and ``maint_wb_err_o``). The AXI master's netlist is
-217 ps, and those of the register block, prefetcher and translation unit
meet the clock. Of the QPC units, the netlists before buffering are
-1,915 ps (router), -1,512 ps (write queue), -315 ps (outstanding manager),
-292 ps (retry queue) and met (front end, write-back buffer, lock table),
and every layout estimate meets the clock (+16 ps to +738 ps). Pins count
every port bit, and are given for the later engine runs and where a
unit's core is sized for them.
At e450eaa (2fd0ef4 for the outstanding manager, with the same RTL) the
netlists before buffering are -1,914 ps (router), -1,153 ps (write queue),
-348 ps (retry queue) and -262 ps (outstanding manager), and the layout
estimates +36 ps, +54 ps, +26 ps and +3 ps.
At 3e48146 the outstanding manager's netlist is -166 ps and its estimate
+32 ps.
At fd0ac84 the retry queue's netlist is -375 ps (``lock_held_i`` through
23 cells to the payload RAM's read address) and its estimate +22 ps. The
write queue's is -251 ps (``u_unit.valid_q`` through 25 cells to the first
RAM's write address) with an estimate of +13 ps. The netlists of the lock
table and of the write-back buffer (71f633a) meet the clock, as before,
with estimates of +738 ps and +41 ps. So does the front end's at 71f633a,
whose worst path takes 1,171 ps of the 1,200 ps between the port budgets
(``retry_free_i`` to ``grant_mask_o``, 26 cells), with an estimate of
+6 ps. The response router's netlist at 2953c99 is -1,883 ps, again from
``s5_requester_i`` to the write enables of the bank macros (9 cells), and
its estimate +68 ps. MTT's netlist at 2fc5eb2 is -148 ps, from the tag
pipeline's ``s3_ctl_q`` into the data banks' new address registers
(``word_q``, 42 cells), and its estimate +3 ps. The netlists of
CQC (db252dd) and SRQC (c205312) are the same line for line but for the
name of the top, at -295 ps along the same kind of path (63 cells) with an
estimate of +17 ps. MPT's netlist at e6ac5b0 is -185 ps, from the
outstanding manager's ``w1_pid_q`` into the response router's
``spill_next_q`` (40 cells), and its estimate +10 ps.
At 7fec6e8 the tag pipeline's netlist is -597 ps and its estimate
+29 ps, and at ee40111, with the new RTL, -114 ps and +35 ps. At 81f25a7
MTT's outstanding manager meets the clock in its netlist, with an estimate
of +28 ps. At d606c6f, with the payload write
ports, it still meets the clock in its netlist, with an estimate of +3 ps,
and a4489e4 gave the same figures.
The QPC retry queue's synthesis warns (SV-276) that six reads indexed by a
slot pointer can pass the end of its 40 entries, where the netlist may give
any value. The pointers advance through a function that wraps from 39 to
0, so we take these reads as never out of range, which was read from the
RTL and not proved.

Of the 372 register files of QPC, 135 hold the response router's banks,
90 the data write queue, 51 each the payload RAMs of the outstanding
manager and the retry queue, and 45 the write-back data. Each of these is
a line or a request wide (about 2,060 bits, so 45 files or more side by
side) and no deeper than 32 words, so cutting sets or PIDs does not remove
any of them. The same holds for the line-wide stage registers, which is why
the engines stay large at any number of sets or PIDs.

Notes on these runs:

* The RAM macros have one timing view, which the flow uses at both corners.
* At BC the flow reports that the FF library's XOR2x2 and XNOR2x2 cells
  have an arc from A to Y that the linked cell lacks, and it
  skips that arc. A hold path through the A pin of one of those two cells
  may therefore go untimed at BC. We did not count how many such paths the
  units have.
* Only the router's own design rule check was run. The KLayout deck of the
  platform was not run on the merged GDS.
* The units are laid out alone, so every port is a pin on the edge of the
  block with the same 900 ps budget on the other side. The wires between
  units inside ``sb_top`` are not part of any run.

Gate-level test
---------------

``make pnr-gate-units`` runs ``dv/gate/test_gate.py`` on ``sb_top`` with the
register block, prefetcher, maintenance engine, AXI master and translation
unit replaced by their synthesis netlists from ``make pnr-synth`` (the runs
in the table above) and the engines in RTL. The netlists run on the
platform's RVT cell models, and every register starts from X. The first
test checks that every control output is known from the first cycle out of
reset and that every register reads its reset value. The second sends a
miss and then a hit to QPC and to MTT, evicts a dirty QPC line and waits
for its write-back, and takes a QPC read-lock with a read held behind it
until the write-unlock. The third (from 74db9e8) sends a miss, its hit and
a dirty eviction with its write-back to each engine in turn, because the
second leaves CQC, SRQC and MPT idle. The reference model checks every
response and every host write, as in the top-level suite, and the check
that control outputs are known stays on through all three tests.

``make pnr-gate-engine ENGINE=NAME`` runs the same tests with one engine
replaced by its full-size netlist from ``make synth-engine`` and the rest of
``sb_top`` in RTL, with our models of the RAM macros
(``dv/gate/sb_macro_models.sv``). ``sb_top`` instances every engine through
a module of its own (``sb_cache_qpc`` and so on, in ``rtl/top/``), and the
engine netlist is the synthesis of that module, so the netlist takes the
module's place in the file list and ``sb_top`` is the shipped RTL. ``make
pnr-gate-engines`` synthesizes and tests the five in turn. Each run below
used one simulator thread and was timed by ``/usr/bin/time -v``. The wall
and CPU times include the simulator's build of the netlist, and the machine
was shared with four other jobs, so the times are only a guide.

=============================  =======  =========  ===========  ==========  ===========  ========  =========
Run                            Commit   Cells      Tests        From X      Peak memory  Wall      CPU
=============================  =======  =========  ===========  ==========  ===========  ========  =========
CQC netlist in sb_top          724f4d1  200,168    3 of 3 pass  pass        4.0 GiB      9:42      436 s
SRQC netlist in sb_top         fb1517b  169,231    3 of 3 pass  pass        3.6 GiB      8:29      410 s
MPT netlist in sb_top          fb1517b  319,333    3 of 3 pass  pass        5.6 GiB      11:28     652 s
MTT netlist in sb_top          724f4d1  548,130    3 of 3 pass  pass        6.9 GiB      16:45     1,106 s
QPC netlist in sb_top          fb1517b  559,947    3 of 3 pass  pass        5.2 GiB      19:34     1,063 s
QPC netlist in sb_top          bb46980  543,635    3 of 3 pass  pass        8.3 GiB      17:51     436 s
QPC netlist in sb_top          d7acea1  563,990    3 of 3 pass  pass        8.5 GiB      5:35      381 s
QPC netlist in sb_top          83d1f4b  569,566    3 of 3 pass  pass        8.5 GiB      5:49      405 s
QPC netlist in sb_top          1f308ab  540,006    3 of 3 pass  pass        7.8 GiB      6:26      428 s
Five units as netlists         fb1517b  -          3 of 3 pass  pass        -            -         -
RTL, as the control            74db9e8  -          3 of 3 pass  pass        -            -         -
=============================  =======  =========  ===========  ==========  ===========  ========  =========

The commit of an engine row is that of its netlist. The test is the one of
74db9e8, and the RTL around the engine is the same at 724f4d1, 74db9e8 and
fb1517b. The QPC row at bb46980 is the netlist of the bank controls from
registers and the data-error decisions at S5 (Bank controls and the
data-error decisions, above), run inside the RTL of the same commit on a
machine loaded to about 20 by other jobs. The row at d7acea1 is the
way-partitioning netlist (Way partitioning, above) inside the RTL of the
same commit, which holds the masks at their reset value of every way, so
it checks the netlist's reset and its release-1.0 behaviour, not a split
mask. The row at 83d1f4b is the netlist of the mends of release 1.1 inside the
RTL of the same commit, and the row at 1f308ab that of the RTL before the S1 move, with
the write-back match flop and the buffer trees of ``make synth-engine``,
inside the RTL of 1f308ab. "From X" is the first test. The make targets are
``pnr-gate-engine ENGINE=NAME`` for the engine rows, ``pnr-gate-units`` and
``pnr-gate-rtl``. The five-unit run had passed the first two tests at
30556c4 as well. Peak memory is the largest resident set of the run, in
GiB. Every engine fitted the machine, so the reduced ``sb_top`` was not
needed.

The full ``make pnr`` at 211fbcc ran the same tests as six jobs of its
own, ``gate-units`` and ``gate-qpc``, ``gate-cqc``, ``gate-srqc``,
``gate-mpt`` and ``gate-mtt``, each of the last five synthesizing its
engine at full size first. All six ended with status 0. Their memory and
times are not given here.

The first MTT run was ended by the kernel's out-of-memory killer after 17
minutes, at 6.1 GiB, in the third test, while other jobs filled the
machine's memory. The simulator's make include reports such a kill as a
wall-clock time-out, because both end with status 137. The row is the
second run, beside which the five-unit run went.

The netlist of the whole ``sb_top`` (1,756,906 cells, 217,288 registers,
from ``make pnr-gate-synth`` at cc8d88b, which is ``make synth``: netlist
-1,714 ps, estimate +44 ps) has not been simulated to the end. ``make
pnr-gate`` runs the test on it. The simulator had taken 15 GB by the time
it reached the first test, on a machine of 24 GB shared with other jobs, so
we stopped it.

What was not run
----------------

* Hold is not timed by synthesis. It is timed at BC in the layout runs only.
* The whole design was not laid out in one piece. CQC, SRQC, MPT and MTT
  were not laid out at their released sizes, and QPC at its released size
  only by units. In the ``make pnr`` run at 211fbcc every QPC unit passes
  but the tag pipeline, whose flow failed in global routing. Its last run
  that routed, at 06a1b97, missed setup and hold and was not checked for
  equivalence (QPC tag above). MTT's outstanding manager at its 128 PIDs
  passes at 211fbcc as well (Place and route).
* The RTL changed again after 3e48146. The data bank controls come from
  registers with the bank reads picked at S2, the write queue's drains are
  registered a cycle ahead, the scrubber reads one bank a pass, and the
  decisions on a line's error flags are taken at S5. Of the units that
  passed before, this touches the QPC retry queue, write queue, lock table,
  write-back buffer, front end and response router, and the four engines
  laid out whole. At this RTL the retry queue, write queue, lock table,
  write-back buffer and response router pass, and so do the four engines
  MTT, CQC, SRQC and MPT (fd0ac84 to e6ac5b0, second table). The front end
  missed in both of its runs at that RTL, on setup and then on one short
  with setup still short after global routing (QPC front above), and
  passes at 81f0e09 and 211fbcc.
* The S1 move (1cc2db8) and the tag pipeline's bank read changes after it
  change the QPC tag unit and the four reduced engines. Of the engines,
  only MTT was synthesized between 1cc2db8 and 211fbcc (``make pnr-synth
  UNIT=mtt``: netlist -361.5 ps from the scrubber's ``line_double_q`` into
  the front end's ``s1_mask_q``, estimate met by 4 ps), and none was laid
  out. The tag unit was laid out at 983073d and 6d42ae7 (QPC tag above).
  At 211fbcc the four engines pass and the tag unit fails in global
  routing (``make pnr``).
* When an engine is synthesized alone, the constraints file's
  ``current_design sb_top`` line does not match the top, and that line is
  skipped with a warning. The rest of the file applies.
