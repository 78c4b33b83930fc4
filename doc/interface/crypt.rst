Downstream encryption (gep_crypt)
=================================

gep_crypt encrypts downstream data frames per queue with AES-128 in counter
mode (FIPS-197, NIST SP 800-38A) and decrypts them at the ONU. No byte is
added to a frame, and the cipher gives confidentiality only. The same RTL
serves both builds. In the OLT build gep_crypt sits between gep_mac's
transmit output and gep_rs's transmit input. In the ONU build it sits between
gep_rs's receive output and gep_mac's receive input. Counter mode makes
encryption and decryption the same keystream XOR, and lets the keystream be
computed before the frame arrives.

What is encrypted
-----------------

Only data frames read from gep_dsq for a queue (one of the LLIDs or the
broadcast queue) whose encryption is enabled are encrypted. MPCPDUs and host
transmit frames always leave in clear, because an ONU needs its GATEs and the
key exchange before it can decrypt anything.

Frame bytes are counted from the DA as byte 0. The encrypted span runs from
byte 12 (the first byte after the SA) through the last byte of the FCS, so
the EtherType, the payload, the padding and the FCS are encrypted. The FCS is
computed over the plaintext, so a frame decrypted with the wrong key fails
the ONU's FCS check and is discarded and counted as CNT_MAC_RX_FCS_ERR.

Preamble code
-------------

Bytes 4 and 5 of the preamble (lane 3 of the Start word and lane 0 of the
next word) carry a key code and the low bits of the frame's IV time. This is
the block's own extension of the preamble of the EFM Clause 65 Test Suite
(Preamble transmission and SLD parsing), where both bytes are 0x55 and are
passed up unaltered.

============== ============================================
bits           field
============== ============================================
byte 5, 7:6    code
byte 5, 5:0    IV time bits 13:8
byte 4, 7:0    IV time bits 7:0
============== ============================================

==== =========================================
code meaning
==== =========================================
00   reserved
01   clear (0x55 in byte 5 carries this code)
10   encrypted under key 0
11   encrypted under key 1
==== =========================================

A clear frame is sent with 0x55 in both bytes, exactly as without
encryption, so every preamble rule of the test suite still holds at the OLT
transmitter while no queue is encrypted. The CRC-8 covers both bytes as sent,
so a corrupted code is caught with the frame.

Counter block
-------------

Keystream block j (j = 0, 1, ...) of a frame is the AES-128 encryption, under
the frame's key, of this 16-byte counter block, byte 0 first in the byte
order of FIPS-197:

======== ==================================================
bytes    contents
======== ==================================================
0 to 3   IV time, 32 bits, most significant byte first
4 to 5   0 and the LLID (bit 15 zero, bits 14:0 the LLID,
         0x7FFF for broadcast), most significant byte first
6        key index in bit 0, bits 7:1 zero
7 to 13  zero
14 to 15 block index j, most significant byte first
======== ==================================================

Byte i of the encrypted span (frame byte 12 + i) is XORed with byte i mod 16
of keystream block i div 16. Because byte 12 is lane 0 of the fifth word
after the Start word, every keystream block covers exactly four XGMII words.
A key is written as 16 bytes, byte 0 first, in the order FIPS-197 uses for
the cipher key.

OLT operation
-------------

Announcements and IV time
~~~~~~~~~~~~~~~~~~~~~~~~~

gep_dss announces every data read request on ``ann`` in the cycle it sends
it to gep_dsq, with the queue's LLID (0x7FFF for the broadcast queue), and
announces a frame again after a cancellation (see Cancellation). Frames reach
gep_crypt in the order of their last announcements. gep_crypt takes at most
one announcement per TQ and holds a second one to the next TQ. The IV time of
a frame is the local TQ (``now.tq``) of the clock in which gep_crypt takes its
last announcement, so no two frames of a port share an IV time.

A held announcement is taken in the clock after phase 0 of the next TQ, as
if gep_dss had made it in that phase 0 clock. If its cancel comes in the
phase 4 clock just before, the cancellation takes effect in the clock of the
take and wins. The announcement is then not taken and uses no TQ, so the
next announcement can still be taken in that TQ. A cancellation that takes
effect after the take leaves the TQ used, and the next announcement waits
for the following TQ.

gep_crypt registers ``ann``, ``ann_cancel`` and ``now`` at its input, so its
tables take every announcement one clock after gep_dss makes it, with the
local time of the clock in which it was made. The keystream schedule below
needs the Start word of a data frame to reach the transmit path at least 6
clocks after its announcement is taken. The transmit path begins behind
three input stages. gep_dss selects a data frame only when its Start word
will reach the port of gep_crypt at least 5 clocks after its last
announcement (gep_dss page), which leaves 1 clock for an announcement that
is taken a clock late because it came with a cancel. gep_crypt asserts the
lead at its transmit path (a_announcement_lead).

At the announcement gep_crypt reads the queue's key state and its keys. If
the queue is enabled and its active key has not expired, the frame is
encrypted under the active key and its index. gep_crypt copies the key into
the engine at that point, so a key written or a command executed later never
changes a frame already announced. A frame announced more than once takes the
key state, key, key index and expiry at its last announcement. A command, a
key switch-over, an expiry or a retirement between a cancel and the
announcement made again therefore applies to the frame.

Cancellation
~~~~~~~~~~~~

gep_dss cancels an announcement on ``ann_cancel`` (its ``crypt_cancel``),
with the announcement's LLID, in these cases:

* The read finds its queue empty, for example when the queue was closed and
  flushed at retirement while its LLID was listed or in service, or when the
  awaited frame was refused by admission. gep_dsq answers the read with an
  ``rd_done`` of 0 bytes and no beat, and the cancel comes in the same cycle.
  Such an announcement is not made again.
* An MPCPDU or a host frame starts on gep_mac's input, or the discard of a
  late GATE starts, while the announcement is live, or in the clock of the
  announcement. The cancel comes in the next clock.
* The frame's first beat has not been offered within 16 clocks of the
  announcement. The cancel comes in the clock after the 16th.

In the last two cases gep_dss announces the same frame again, with the same
LLID, when it can follow without another frame before it. A cancel can
therefore come long after its announcement, up to the length of a maximum
frame and its stretched gap, which is thousands of clocks, and the frame can
be announced again a few clocks or thousands of clocks after the cancel.

A cancel cancels the youngest announcement not yet cancelled, whose LLID it
must carry (assertion a_cancel_matches_youngest). An announcement in the
same cycle as the cancel is newer and is not cancelled, and it is taken in
the next clock at the earliest. The cancellation takes effect one clock
after the cancel, whether the cancelled announcement is still held for its
TQ or has been taken. In that clock gep_crypt frees the announcement's
context, clears its bank and stops any of its blocks still in an engine, so
none of them is written afterwards. This holds in every state of the context,
from an announcement still held to one with all six blocks computed and
written. The frame ahead, which may still be leaving, and the next
announcement are not affected. A cancelled announcement opens no frame, and
its IV time is never used. An expiry found by a taken announcement stands
after its cancel (see Expired keys).

Departure bound
~~~~~~~~~~~~~~~

The ONU rebuilds the IV time from the 14 carried bits, which is exact while
the OLT's delay from the IV time to the TQ in which the frame's DA leaves the
pins is below 2^14 - 1,024 TQ (15,360 TQ). gep_dss requests a data frame
only after the data frame ahead of it has been selected and its read has
ended, and no other frame starts between a live announcement and its frame
(gep_dss page). What lies between an announcement and its frame's Start is
therefore the rest of the frame ahead and its gap. A frame ahead that still
waits for the gap of the frame before it has been read from the RAM whole
before its first beat left, so it is at most 16 beats long (gep_dsq page),
and that case is the shorter one at every ratio up to 16. Counted from the
clock of the announcement to the clock in which the DA leaves the pins, the
worst case is an announcement in the clock after the sof handshake of a
2,000-byte frame (B = 2,004 bytes with the FCS). That frame's Start word and
preamble take 2 words, its data, FCS and Terminate 502 words, and its gap
3 + E idle words. The announced frame's DA then reaches the pins 10 clocks
after its Start word leaves gep_mac (3 clocks and CRYPT_TX_LATENCY). The delay
is therefore at most 517 + E clocks, where

  E = floor((4 x IPG_DEN - 1 + 2,004 x IPG_NUM) / (4 x IPG_DEN))

is the stretch of gep_mac's gap rule with the accumulator at its largest
remainder (gep_mac page). The IV time is the TQ of the clock of the
announcement or later, so the delay from the IV time to the TQ of the DA is
at most floor((521 + E) / 5) TQ.

==========================  =====  ===========
IPG_NUM / IPG_DEN           E      bound
==========================  =====  ===========
0                           0      104 TQ
32/223 (FEC)                72     118 TQ
16/1 or 2,640/165           8,016  1,707 TQ
==========================  =====  ===========

gep_crypt asserts that every encrypted frame leaves within DEPARTURE_BOUND =
2,048 TQ of its IV time (a_departure_bound). Clear and blanked frames are not
bounded, because their IV time is never used. Keep IPG_NUM at most 16 times
IPG_DEN while any queue is encrypted (gep_mac page). The assertion's bound is
then kept with margin, because it would be reached at a ratio of about 19.4,
and the ONU's rebuild stays exact up to a ratio of about 152.

Datapath and latency
~~~~~~~~~~~~~~~~~~~~

Every XGMII word, of a clear or an encrypted frame or idle, leaves gep_crypt
exactly CRYPT_TX_LATENCY = 7 clocks after it entered, so gep_crypt never
delays a frame by a variable amount. A frame ends at the first word after its
Start word that holds a control character, normally its Terminate, but also
an Error (an underrun) or a new Start. gep_mac's timestamps include these 7
clocks (gep_mac page), so MPCPDU timestamps stay exact. gep_mac marks every
data frame in the sideband that comes with its Start word (``tx_meta.data``),
and every such frame must match the head of the announcement FIFO.

gep_crypt never changes the preamble words on ``tx_out``, so lane 3 of the
Start word and lane 0 of the next word leave as gep_mac sent them. Bytes 4
and 5 leave in ``tx_out_meta.pre45`` with the Start word, and gep_rs writes
them into those lanes.

The keystream is computed by three interleaved AES-128 engines of one round a
clock, each expanding its key beside its rounds. The first key addition is
made in the clock in which a block is issued to its engine, which can be the
clock of that engine's last round of the block before. A block therefore
holds its engine for exactly 10 clocks, and the three engines give three
blocks every 10 clocks, where line rate needs one every four.

The budget of the 24-cycle downstream latency on an empty queue, counted from
the cycle in which the first AXI beat is accepted, is then as follows.

=====  ============================================================
cycle  step
=====  ============================================================
6      ``rd_req`` and announcement from gep_dss
7      announcement registered and taken, key state and key row read
8      key state and key row registered, engine chosen, first key added
9      first round of the first block
13     gep_mac takes sof
14     Start word enters gep_crypt
17     Start word enters the transmit path
18     last round of the first block
19     first block written to its bank
21     Start word leaves gep_crypt
22     XGMII Start at the pins, frame byte 12 enters gep_crypt
25     frame byte 12 XORed in the last stage of gep_crypt
=====  ============================================================

So encryption adds 7 cycles to the latency of an empty queue, 15 cycles
without it, and the first block is ready 6 cycles before it is needed. The
downstream latency tests measure 22 cycles (``make test VARIANT=olt``).

Keystream scheduling
~~~~~~~~~~~~~~~~~~~~

The length of a frame is not known at its announcement, frames follow each
other at the minimum gap, and the next frame can be announced while the
engines still work on the current one. gep_crypt therefore serves the frame
in progress first and schedules the rest by deadline.

Each announcement taken opens one of four contexts, in announcement order. A
context holds the frame's key, IV time, LLID and key index, and counts the
blocks issued for it. Only the two oldest contexts issue blocks, and a context
stops when the word that ends its frame enters gep_crypt. A cancelled
announcement removes its context, which is always the youngest (see
Cancellation). Each of the two oldest contexts has a bank of six blocks, and
a block is issued only while its context has fewer than six blocks issued
and not yet used. The two banks alternate between contexts. An engine
makes the last round of a block issued in clock L in clock L + 10, and the
block is registered and written into its bank in clock L + 11. An empty bank
passes the block that is written into it to the XOR stage in the same clock,
so the block can be XORed from clock L + 11.

In every clock in which an engine is free, the next block goes to the frame
in progress (started and not yet ended) while its bank has room. The frame
behind it cannot start before it ends, and its end stops the blocks beyond it
and frees their engines, so that frame loses nothing by waiting. Otherwise
the block goes to whichever of the two contexts needs its next block first.
Block j of a frame whose Start word entered the transmit path in clock S is
XORed in clock S + 8 + 4j. For a frame that has not started, gep_crypt takes
the earliest Start the rest of the OLT allows:

* 6 clocks after its announcement is taken, the rule given under
  Announcements and IV time;
* 4 clocks after the current clock while the frame ahead has not ended,
  because the Terminate of that frame and three idle words must come first;
* 21 clocks after the Start of the frame ahead, one less than a 64-byte
  frame with its preamble and minimum gap.

The comparison is made one clock ahead of its use. When the word that ends a
frame enters gep_crypt, its block count is known, the blocks beyond it are
stopped and their engines are free a clock later. The bank of a frame is
cleared when that word leaves the XOR stage.

The worst case is a frame whose announcement is taken 6 clocks before its
Start word enters the transmit path, right behind a frame whose blocks hold
all three engines. Its block 0 is needed 14 clocks after the take and is
ready 11 clocks after its issue. The earliest issue is 1 clock after the
take, with the key row read for it, so the block must find an engine within
2 clocks, which is the margin. The frame ahead has ended by then. A block
that it still needs is in its last round at the latest in the clock after
its end enters the transmit path, and the blocks beyond its end are stopped
in that clock, so every engine is free.

Serving the frame in progress first also covers a late cancel. The cancelled
context may have taken engines from the frame in progress and left its bank
low, and the context of the announcement made again starts with no block.
By deadline alone, that new context would win the engines and the frame in
progress could miss a block.

A frame can also end long before the third bound, because an underrun or an
errored end beat of gep_mac ends it at any word. Its blocks beyond the end
are then stopped in the clock after the word that ends it enters the
transmit path, and their engines take the next frame's first blocks in that
clock. If the next Start word follows at the minimum gap, 4 clocks after the
ending word, its block 0 is ready in exactly the clock in which it is XORed,
so this path has no spare clock. It relies on the bank passing a block in the
clock of its write.

gep_crypt asserts that the block is in its bank, or is being written into
it, whenever a word of the encrypted span reaches the XOR stage
(a_keystream_never_late). Should a block
ever be missing, the rest of the frame is sent as a blanked frame (see Expired
keys), so neither plaintext nor a wrong keystream leaves.

Expired keys
~~~~~~~~~~~~

The age of the active key is the unsigned 32-bit difference of the local
time and its activation time. At an announcement the local time is the
frame's IV time. The key expires once its age reaches
CRYPT_LIFETIME, which is at most 2^31 TQ. Expiry is found in two places:

* when a frame of the queue is announced;
* by the key-state sweep (Table pipeline), which raises the interrupt of an
  expired key at most (LLID count + 1) x 64 + 96 clocks after its age
  reaches CRYPT_LIFETIME (32,928 clocks, 6,586 TQ, at 512 LLIDs), well
  within 2^16 TQ.

On finding an enabled queue's active key expired, gep_crypt sets its expired
flag, pushes the queue index into the expiry FIFO (8 entries) and raises the
CRYPT interrupt. A full FIFO drops the event and counts it in
CRYPT_EXP_LOST, and the interrupt is raised for a lost event as well, so
every event gives exactly one interrupt. The flag stays set until the queue
is enabled again or switched to a loaded key, or the queue is retired.

A find at an announcement blanks the frame at once, but the flag, the event
and the interrupt are left to the table pipeline. There a find waits for the
step in progress, three earlier finds, and the retirements, urgent sweep
visits and configuration accesses that are started before its own check. An
access can be started ahead of every check, and each retirement or urgent
visit lets one more access in. While no more than two retirements arrive, a
find therefore waits for at most two retirements, four urgent visits and ten
accesses, and its interrupt is raised within FIND_IRQ_TQ = 50 TQ of the
announcement's IV time. A switch, disable or retirement of the queue that is
executed before the find is recorded pushes the event itself, and the find
then has no further effect. So every find raises exactly one interrupt, and
the flag ends as the command leaves it (set after a disable, clear after a
switch or a retirement).

A frame whose key has expired is sent with its encrypted span replaced by
zeros and its Terminate replaced by an Error character (0xFE), with 0x55 in
preamble bytes 4 and 5, and counted as CNT_CRYPT_BLANKED in the queue's LLID
row (the global row for broadcast). Neither plaintext nor a keystream that
could repeat reaches the fiber.

Key slots and commands
~~~~~~~~~~~~~~~~~~~~~~

Each queue has two key slots, an enable, an active index, an activation time
and an expired flag, and each slot has a loaded bit. A key write sets the
slot's loaded bit, and activating a slot clears it, so every key written is
used in at most one activation. After a core reset every key is zero and
every loaded bit clear.

You install and switch keys as follows:

#. Write the key into a slot (table 0). The slot is loaded.
#. Enable the queue with that slot (CRYPT_CMD). The slot becomes active with
   activation time ``now.tq``, taken in a clock between the request and its
   answer.
#. To switch, write the new key into the other slot, then switch to it. The
   old slot can then be rewritten.

Every command and key write is executed by gep_crypt's own pipeline, in order
with the announcements. A frame uses the key state and key that are in the
tables when gep_crypt takes its last announcement. An access that is answered in
clock N has written the tables in clock N - 1, so a frame announced in clock
N - 1 or later uses the new state, and a frame announced in clock N - 3 or
earlier uses the old state. No announcement made in clock N - 2 is taken
directly, because a take holds off the write. A held announcement counts as
made in the phase 0 clock of the TQ in which it is taken (Announcements and
IV time). One that waits for a free context counts as made in the clock
before it is taken. Frames
leave in announcement order, so once an ONU has seen a frame under the new
index, no frame under the old one follows. The time base is never loaded
while any queue is enabled (see Errors), and after a core reset the time
restarts at 0, so you must never install a key again that was used before a
core reset.

Retirement
~~~~~~~~~~

gep_crypt is one step of LLID retirement. gep_mpcp sends ``retire`` with the
LLID, and gep_crypt disables the queue, zeroes both keys, clears both loaded
bits and the expired flag, and answers with ``retire_ack``, at most 28 clocks
after the request (Table pipeline). gep_mpcp must keep at most one
retirement outstanding, which gep_crypt asserts (a_one_retirement).
gep_mpcp frees the LLID only after this answer and those of the other
units, so a reused LLID starts in clear and never inherits the previous
owner's key.

A frame announced before the retirement keeps the key state it took, and a
frame announced after it leaves in clear. This includes a frame whose
announcement was cancelled before the retirement and is made again after
it. gep_mpcp sends ``retire`` only after gep_dsq reports the queue flushed,
which is after the last frame of the queue has been selected and so
announced for the last time, so in the OLT no frame of a retired LLID
leaves in clear.

Table pipeline
~~~~~~~~~~~~~~

Key writes, table reads, commands, retirements, the checks of finds and the
visits of the key-state sweep are executed one at a time by gep_crypt's
table pipeline. Each of these steps reads the queue's rows, decides and
writes them back, and an announcement takes the tables' port ahead of it. A
step lasts at most 7 clocks. A switch, a disable or a retirement of an
enabled queue whose key has not expired lasts at most 14 clocks, because it
also waits until the announcements that read the old row have been checked
for expiry. A step reaches these lengths only when announcements are taken
in the clocks around its read and its write.

A tick every 64 clocks owes the sweep one visit, and the visits take the
queues in turn, queue 0 first and broadcast last. A visit measures the age of
the queue's active key with the local time of a clock inside the visit. If
the key has expired, the visit raises the interrupt at its end, at most 7
clocks after it starts.

Whenever the pipeline is free, it starts the first of these that is waiting:

#. a retirement;
#. an urgent sweep visit;
#. a configuration access;
#. the check of the oldest find;
#. a sweep visit.

A visit becomes urgent when the next tick comes while it is still owed. An
urgent visit starts within 27 clocks, because it waits at most for a step
that started just before it and for one retirement. The load on the
configuration bus can therefore delay a visit by one tick interval but can
never drop it.

A configuration access that meets an urgent visit waits for it and is
answered after it. The answer is the same as without the visit, and the
access is never refused because of it. The worst wait of an access is a
step of 7 clocks in progress, a retirement, an urgent visit, a second
retirement that arrives during the visit, and the access itself. Before the
sweep could win, this page gave 24 clocks for an access and 16 for a
retirement, which did not allow for steps of 14 clocks.

========================================================  ==================================
quantity                                                  bound
========================================================  ==================================
start of a sweep visit after its tick                     92 clocks
sweep interrupt after the start of its visit              7 clocks
sweep interrupt after a key's age reaches the lifetime    (LLID count + 1) x 64 + 96 clocks
configuration access, request to answer                   56 clocks
retirement, ``retire`` to ``retire_ack``                  28 clocks
========================================================  ==================================

The access and retirement bounds are asserted (a_config_answer_bound and
a_retire_answer_bound), and so are the wait of an urgent visit
(a_sweep_urgent_bound) and the rule that no tick comes while two visits are
owed (a_sweep_owes_two_at_most).

Errors
~~~~~~

A refused access has no effect and is answered with the configuration bus
error, so the APB access ends with PSLVERR, and a table access sets the error
bit of TBL_STATUS.

=====================================================  ===============================================
case                                                   outcome
=====================================================  ===============================================
key write to the active slot of an enabled queue       refused
key write to a queue index above the LLID count        refused
enable of a queue with a slot that is not loaded       refused
enable of a queue that is already enabled              refused (use switch)
switch of a queue that is not enabled                  refused
switch to a slot that is not loaded                    refused, including the active slot
disable of a queue that is not enabled                 accepted, no effect
command with a queue above the LLID count              refused
command with operation 3                               refused
read of table 0 (keys)                                 zero, refused above the LLID count
read of CRYPT_CMD                                      zero
write to CRYPT_STATUS, CRYPT_EXPIRED, CRYPT_EXP_LOST   refused
access to an offset not listed                         refused
CRYPT_LIFETIME write of 0 or above 2^31                refused
write to table 1                                       refused
load of the local time while any queue is enabled      refused by gep_mpcp (gep_mpcp page)
expired key                                            frames blanked and counted, see Expired keys
data frame with no announcement                        frame blanked, not counted, assertion fails
key switch with frames in flight                       announced frames keep the old key
command between a cancel and the new announcement      applies to the frame
disable in mid-traffic                                 frames announced before it stay encrypted,
                                                       later frames leave in clear
core reset in mid-frame                                every key zeroed, every queue disabled,
                                                       every access refused until CRYPT_STATUS
                                                       init_done
=====================================================  ===============================================

A core reset cuts the frame in flight. gep_crypt sends idle from the reset
until the first Start word that enters it after the reset. From the reset it
writes both tables to zero, which takes LLID count + 1 clocks. Until init_done
is set every configuration access is answered with an error, and
announcements wait.

OLT registers
~~~~~~~~~~~~~

Offsets are byte offsets in unit window 12 (0xC000).

======  ===============  ====  ==========  ==============================================================
offset  name             type  reset       fields
======  ===============  ====  ==========  ==============================================================
0x000   CRYPT_STATUS     RO    0           [0] init_done, [25:16] number of enabled queues
0x004   CRYPT_LIFETIME   RW    0x80000000  [31:0] key lifetime in TQ, 1 to 2^31
0x008   CRYPT_CMD        WO    0           [9:0] queue (LLID, or the LLID count for broadcast),
                                           [17:16] operation (0 disable, 1 enable, 2 switch, 3 refused),
                                           [20] slot
0x00C   CRYPT_EXPIRED    RC    0           [31] valid, [9:0] queue, pops the expiry FIFO,
                                           reads zero when the FIFO is empty
0x010   CRYPT_EXP_LOST   RC    0           [7:0] expiry events lost at a full FIFO, saturating,
                                           cleared by the read
======  ===============  ====  ==========  ==============================================================

The queue index of the broadcast queue is the LLID count (HOST_BUILD bits
31:16).

OLT tables
~~~~~~~~~~

=====  =============  ==============  ===================================================
table  name           index           entry
=====  =============  ==============  ===================================================
0      key            2 x queue +     bits 127:0 the key, byte 0 in bits 127:120,
                      slot            write only (reads return zero)
1      key state      queue           [31:0] activation time, [32] enable, [33] active
                                      index, [34] expired, [35] slot 0 loaded,
                                      [36] slot 1 loaded, read only
=====  =============  ==============  ===================================================

The key table holds both keys of a queue in one 256-bit row of a one-port
macro, and the key-state table one row per queue in another. Announcement
reads take priority, and every register or table access is answered within
56 clocks of its request (Table pipeline).

ONU operation
-------------

The ONU decrypts only while CRYPT_ONU_CTRL decrypt enable is set, which is
clear after reset. While it is clear, gep_rs passes preamble bytes 4 and 5
up unaltered as the reference documents state, no frame is decrypted or
discarded by gep_crypt, and the test suite's receive cases run that way.

While decrypt enable is set, gep_rs hands the two bytes to gep_crypt with the
frame's Start word, and gep_crypt decodes the code of every frame that gep_rs
accepted:

======  =====================================================================
code    action
======  =====================================================================
01      clear, bytes 4 and 5 kept as received
10, 11  decrypted with key 0 or 1 of the frame's class, if that key is
        enabled. gep_rs restores 0x55 in both bytes.
10, 11  key not enabled: discarded and counted as CNT_CRYPT_DISCARD
00      reserved: discarded and counted as CNT_CRYPT_DISCARD
======  =====================================================================

A frame with mode 1 belongs to the broadcast class and uses the broadcast
keys. A frame with mode 0 uses the unicast keys. A discarded frame is turned
into idle from its Start through the word that ends it, so gep_mac never sees
it. As on the OLT, a frame ends at the first word after its Start word that
holds a control character, so a frame that gep_rs passes up ending in an
Error (a line error) or cut short by a new Start closes its context there.
CNT_CRYPT_DISCARD is counted in the row of the frame's LLID (the global row
for LLIDs at or above the counter table's row count).

gep_crypt delays every received word by CRYPT_RX_DELAY = 13 clocks, enough for
the key selection and the engines to produce the first block before byte 12. A
frame whose Start word enters in clock S opens its context in S + 1, its first
block is issued to an engine in S + 2, starts its rounds in S + 3 and is in its
bank from S + 13, and byte 12 is XORed in S + 16. The blocks are scheduled as
on the OLT, with every deadline known from the Start word. gep_rs marks the
DA arrival before that delay, and gep_mac adds the delay to the arrival time
of every received frame, so the time adoption and the receive timestamps stay
exact.

The IV time is rebuilt from the 14 carried bits c and the ONU's local TQ t in
the clock in which the frame's Start word enters gep_crypt, as the value with
low bits c in the window from t - 2^14 + 1,025 to t + 1,024:

  IV = (t + 1,024) - ((t + 1,024 - c) mod 2^14)

This is exact while the OLT's delay stays below 15,360 TQ and the ONU's time
error below 1,024 TQ. The Start word enters gep_crypt a few clocks after the
DA was at the receive pins, which the margin of 1,024 TQ covers.

When gep_crypt starts to decrypt a frame, at its Start word, it records the
key index as the last index of the frame's class. When the index differs from
the one recorded before, or is the first since reset, it raises the CRYPT
interrupt, which tells you the OLT has switched and the old slot may be
rewritten. When gep_mpcp deregisters, both unicast key enables are cleared.

ONU registers
~~~~~~~~~~~~~

Offsets are byte offsets in unit window 12 (0xC000). A key register k of a
key holds bytes 4k to 4k + 3, byte 4k in bits 31:24. Key registers are write
only and read zero. A frame is decrypted or discarded with the keys and
enables as they are when its Start word reaches gep_crypt. A write answered
in clock N applies to every frame whose Start word enters gep_crypt in clock
N - 1 or later, and not to a frame whose Start word entered earlier.

==============  ================  ====  =====  ==============================================
offset          name              type  reset  fields
==============  ================  ====  =====  ==============================================
0x000           CRYPT_STATUS      RO    1      [0] init_done
0x004           CRYPT_ONU_CTRL    RW    0      [0] decrypt enable, [1] unicast key 0 enable,
                                               [2] unicast key 1 enable, [3] broadcast key 0
                                               enable, [4] broadcast key 1 enable
0x008           CRYPT_ONU_LAST    RO    0      [0] last unicast index, [1] a unicast frame
                                               was decrypted, [8] last broadcast index,
                                               [9] a broadcast frame was decrypted
0x010 to 0x01C  CRYPT_UKEY0_0..3  WO    0      unicast key 0
0x020 to 0x02C  CRYPT_UKEY1_0..3  WO    0      unicast key 1
0x030 to 0x03C  CRYPT_BKEY0_0..3  WO    0      broadcast key 0
0x040 to 0x04C  CRYPT_BKEY1_0..3  WO    0      broadcast key 1
==============  ================  ====  =====  ==============================================

A core reset clears every ONU key and register, and ``init_done`` rises in the
first clock after the reset, because the ONU keeps no table. A write to
CRYPT_STATUS or CRYPT_ONU_LAST, an offset not listed and every table access
are refused.

Interrupt and counters
----------------------

gep_crypt raises IRQ_STATUS bit 16 (CRYPT): at the OLT when an expiry event
is pushed, at the ONU when the last index of a class changes. Its counter
ids share numbers with counters of units that the same build does not
contain, so the counter table keeps 32 counters per row.

=================  ====  =====  ==================================================
counter            id    build  event
=================  ====  =====  ==================================================
CNT_CRYPT_BLANKED  27    OLT    a frame blanked for an expired key
CNT_CRYPT_DISCARD  21    ONU    a frame discarded for a disabled key or the
                                reserved code
=================  ====  =====  ==================================================

Ports
-----

=========== ===== ===================== ===================================================
port        dir   type                  function
=========== ===== ===================== ===================================================
clk, rst_n  in                          core clock and reset
now         in    ``gep_now_t``         local time
init_done   out   1                     tables initialised
cfg_req     in    ``cfg_req_t``         configuration bus request
cfg_rsp     out   ``cfg_rsp_t``         configuration bus response
cnt_evt     out   ``gep_cnt_evt_t``     counter events
irq_crypt   out   1                     CRYPT interrupt event, one-cycle pulse
ann         in    ``gep_llid_msg_t``    OLT: frame announcement from gep_dss
ann_cancel  in    ``gep_llid_msg_t``    OLT: cancel of the youngest announcement,
                                        from gep_dss (``crypt_cancel``)
tx_in       in    ``gep_xgmii_t``       OLT: word from gep_mac
tx_in_meta  in    ``gep_tx_meta_t``     OLT: sideband of gep_mac, valid with the Start word
tx_out      out   ``gep_xgmii_t``       OLT: word to gep_rs
tx_out_meta out   ``gep_tx_meta_t``     OLT: sideband with preamble bytes 4 and 5,
                                        valid with the Start word
any_enabled out   1                     OLT: some queue has encryption enabled
retire      in    ``gep_llid_msg_t``    OLT: retirement request from gep_mpcp
retire_ack  out   ``gep_llid_msg_t``    OLT: retirement done
rx_in       in    ``gep_xgmii_t``       ONU: word from gep_rs
rx_in_meta  in    ``gep_rs_rx_meta_t``  ONU: sideband of gep_rs, valid with the Start word
rx_out      out   ``gep_xgmii_t``       ONU: word to gep_mac
rx_out_meta out   ``gep_rs_rx_meta_t``  ONU: sideband, delayed with the Start word
decrypt_en  out   1                     ONU: CRYPT_ONU_CTRL decrypt enable, to gep_rs
registered  in    1                     ONU: the ONU is registered (from gep_mpcp)
=========== ===== ===================== ===================================================

Ports of the other build are tied off at the top level.
