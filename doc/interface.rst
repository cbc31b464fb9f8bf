Agusan-D2D interface specification
==================================

Agusan-D2D is a die-to-die adapter. Two adapters, one per die, form a link of
32 data lanes and 2 spare lanes in each direction. Each lane moves one 32-bit
word per cycle of the 400 MHz PHY word clock. The adapter carries AXI4,
AXI4-Stream and four coherence virtual channels (VCs) in 256-byte flits with a
CRC-32, go-back-N replay, lane repair onto the spares and width degrade to 16
or 8 lanes. This document states what is seen at the ports, on the lanes, on
the sideband and in the registers. A rule given here is the rule the reference
model and the tests check.

Configuration and parameters
----------------------------

The top module is ``agd_adapter``. It takes one configuration struct and the
port structs as type parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``AgdDefaultCfg``
     - ``agd_cfg_t`` configuration struct, see below
   * - ``axi_req_t``, ``axi_rsp_t``
     - ``agd_axi_req_t``, ``agd_axi_rsp_t``
     - AXI4 request and response structs (512-bit data, 4-bit ID, 64-bit address)
   * - ``coh_req_t``, ``coh_rsp_t``
     - ``agd_coh_req_t``, ``agd_coh_rsp_t``
     - coherence valid and payload struct, ready struct
   * - ``str_req_t``, ``str_rsp_t``
     - ``agd_str_req_t``, ``agd_str_rsp_t``
     - AXI4-Stream payload and valid struct, ready struct

.. list-table:: ``agd_cfg_t`` fields
   :header-rows: 1

   * - Field
     - Default
     - Small (``AgdSmallCfg``)
     - Meaning
   * - ``NumLanes``
     - 32
     - 8
     - data lanes per direction
   * - ``NumSpares``
     - 2
     - 1
     - spare lanes per direction
   * - ``ReplayDepth``
     - 128
     - 128
     - replay buffer, flits
   * - ``RxBufDepth``
     - 256
     - 64
     - receive buffer entries per VC
   * - ``TxQueueDepth``
     - 4
     - 4
     - transmit queue, messages per VC
   * - ``DeskewDepth``
     - 16
     - 16
     - deskew FIFO, words per lane
   * - ``SkewMax``
     - 8
     - 8
     - skew bound, words
   * - ``MarkerRows``
     - 4,096
     - 4,096
     - rows between marker rows in ACTIVE
   * - ``AlignMarkerRows``
     - 32
     - 32
     - rows between marker rows in ALIGN
   * - ``SbBitClocks``
     - 8
     - 8
     - sideband bit time, clocks
   * - ``BRespDepth``
     - 64
     - 64
     - AXI B response store entries
   * - ``AxiTags``
     - 64
     - 64
     - read tags and write tags, each

The physical lane count is ``NumLanes + NumSpares`` (34 by default, 9 in the
small configuration). A beat is ``NumLanes`` words (1,024 bits, 8 slots by
default; 256 bits, 2 slots in the small configuration). The small
configuration is the one ``make pnr`` builds. It has the x8 width only.

Ports
-----

Every port is synchronous to ``clk``, except ``rst_n`` and ``sb_rx``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - PHY word clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low; the logic leaves reset on the second
       rising edge of ``clk`` after ``rst_n`` rises (two-flop release)
   * - ``paddr``
     - in
     - 16
     - APB4 address, byte address, bits 1:0 ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready``, ``prdata``, ``pslverr``
     - out
     - 1, 32, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of the enabled interrupt status bits
   * - ``axi_sub_req``, ``axi_sub_rsp``
     - in, out
     - struct
     - local AXI4 subordinate: the local fabric issues here
   * - ``axi_mgr_req``, ``axi_mgr_rsp``
     - out, in
     - struct
     - remote AXI4 manager: transactions from the far die are issued here
   * - ``coh_tx_req``, ``coh_tx_rsp``
     - in, out
     - struct
     - coherence messages from the local stack (request, snoop, response, data)
   * - ``coh_rx_req``, ``coh_rx_rsp``
     - out, in
     - struct
     - coherence messages to the local stack
   * - ``str_tx_req``, ``str_tx_rsp``
     - in, out
     - struct
     - AXI4-Stream into the adapter (TDATA 512, TKEEP 64, TLAST, TUSER 32, TVALID; TREADY)
   * - ``str_rx_req``, ``str_rx_rsp``
     - out, in
     - struct
     - AXI4-Stream out of the adapter
   * - ``quiesce_req``
     - out
     - 3
     - per stack (0 AXI, 1 coherence, 2 stream): stop issuing
   * - ``quiesce_ack``
     - in
     - 3
     - per stack: the stack has stopped and holds nothing in flight
   * - ``phy_tx_data``
     - out
     - 34 x 32
     - transmit word per physical lane
   * - ``phy_tx_valid``
     - out
     - 34
     - transmit word valid per lane
   * - ``phy_tx_lane_en``
     - out
     - 34
     - lane enable per lane; a disabled lane may be powered down by the PHY
   * - ``phy_loopback``
     - out
     - 1
     - asks the PHY to loop its own transmit lanes back to its receive lanes
   * - ``phy_rx_data``
     - in
     - 34 x 32
     - receive word per physical lane
   * - ``phy_rx_valid``
     - in
     - 34
     - receive word valid per lane
   * - ``sb_tx``
     - out
     - 1
     - sideband transmit wire, idle high
   * - ``sb_rx``
     - in
     - 1
     - sideband receive wire, asynchronous, idle high
   * - ``die_id``
     - in
     - 4
     - die-ID strap, static; the two ends of a link must differ

The coherence structs carry, per VC, a valid bit and its payload: request,
snoop and response carry a 128-bit header, data carries a 128-bit header and a
512-bit beat. ``coh_rsp_t`` carries one ready bit per VC. Each of the four VCs
moves one message per cycle in each direction.

Every ready output (``str_tx_rsp.tready``, the four coherence readies, the
AXI4 readies) is low while the adapter is in reset, while its stack is
disabled, while the link is not up and while the transmit queue behind it is
full. The AXI4 bridge has two exceptions. RREADY and BREADY of the manager
depend only on its own room and are high while it drops old responses, in
every link and stack state (see Manager). The subordinate takes AW, AR and W
in LINK_DOWN, and W beats still owed after a link reset, to complete them
with SLVERR (see Link down, link reset and stack disable). The stream and
coherence readies, AWREADY and ARREADY also follow the quiesce rule under
Stack enable and disable. Every valid output is low while the adapter is in
reset. The first cycle after ``rst_n`` rises may carry a
valid input, and the adapter must not lose it: it is either accepted (ready
high) or left waiting.

The ports share ``rst_n`` with the local fabric, as AXI4 expects of the two
ends of an interface. An adapter reset while its fabric runs on therefore
drops its valid outputs in the middle of a transfer, including the AXI4
manager's AW, W and AR in the middle of a burst, and the fabric must be reset
with it.

Flits
-----

A flit is 256 bytes in 16 slots of 16 bytes. Slot ``s`` is flit bits
``[128s+127:128s]`` and flit byte ``k`` is bits ``[8k+7:8k]``. Slots 0 to 14
carry messages, filled from slot 0. Slot 15 is the trailer. Message slots that
are not used are zero.

.. list-table:: Trailer (slot 15), bit 0 is flit bit 1,920
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``used_slots``
     - message slots used, 0 to 15; 0 is an idle flit or a sequenced empty flit
   * - 48:4
     - ``slot_vc``
     - VC of slot ``k`` at bits ``[4+3k+2:4+3k]``, ``k`` = 0 to 14; zero beyond ``used_slots``
   * - 58:49
     - ``seq``
     - sequence number of a payload or sequenced empty flit; zero in an idle flit
   * - 68:59
     - ``ack_seq``
     - newest seq accepted in order by this end's receiver
   * - 69
     - ``nak``
     - an error episode is open at this end's receiver
   * - 72:70
     - ``credit_vc``
     - VC whose credit count follows
   * - 84:73
     - ``credit_count``
     - cumulative count of freed receive entries of that VC, modulo 4,096
   * - 86:85
     - ``cfg_epoch``
     - configuration epoch under which the flit was packed
   * - 87
     - ``rx_ready``
     - this end's receiver is aligned and accepts flits
   * - 91:88
     - ``rx_map_epoch``
     - map epoch this end's receiver is aligned on
   * - 92
     - ``marker_req``
     - asks the far transmitter for a marker row
   * - 93
     - ``seq_empty``
     - a sequenced empty flit: no messages, takes a seq and a replay entry
   * - 95:94
     - reserved
     - zero
   * - 127:96
     - ``crc``
     - CRC-32 of flit bytes 0 to 251

The seq, ``used_slots``, ``slot_vc``, ``cfg_epoch`` and ``seq_empty`` are fixed
when the flit is packed. The ACK and NAK, the credit fields, ``rx_ready``,
``rx_map_epoch``, ``marker_req`` and the CRC are stamped at every
transmission, so a replayed flit carries fresh ones.

There are three kinds of flit:

- A payload flit has ``used_slots`` above 0. It takes a seq and a replay entry.
- A sequenced empty flit has ``used_slots`` 0 and ``seq_empty`` 1. It takes a
  seq and a replay entry. It is sent at a flit boundary when a configuration
  switch is due and no payload flit is ready.
- An idle flit has ``used_slots`` 0 and ``seq_empty`` 0. It takes no seq and
  is not replayed. It carries ACK, NAK and a credit count, so it is the
  explicit ACK flit. The transmitter sends one at every flit boundary where it
  has nothing else to send. Slot 0 of an idle flit carries the freed count of
  every VC (see Credits), and its other message slots are zero.

CRC-32
~~~~~~

The CRC is the IEEE 802.3 CRC-32 (polynomial 0x04C11DB7, reflected, initial
value and final XOR 0xFFFFFFFF), computed over flit bytes 0 to 251 in byte
order. It equals zlib's ``crc32(0, flit, 252)``. The 32-bit value is stored
little-endian in bytes 252 to 255, so trailer bits ``[127:96]`` hold it
unchanged.

Messages
~~~~~~~~

Every message starts with a header slot. Its length in slots follows from its
VC and, for VC 2, from header bit 0.

.. list-table::
   :header-rows: 1

   * - VC
     - Class
     - Slots
     - Header slot (bit 0 first)
     - Further slots
   * - 0
     - AXI request (AW or AR)
     - 1
     - ``is_write`` 0, ``tag`` 6:1, ``id`` 10:7, ``addr`` 74:11, ``len`` 82:75,
       ``size`` 85:83, ``burst`` 87:86, ``lock`` 88, ``cache`` 92:89,
       ``prot`` 95:93, ``qos`` 99:96, ``region`` 103:100, ``user`` 127:104
     - none
   * - 1
     - AXI write data
     - 5
     - ``tag`` 5:0, ``last`` 6, ``strb`` 70:7, zero above
     - WDATA 127:0 to 511:384
   * - 2
     - AXI response, R
     - 5
     - ``is_b`` 0 = 0, ``tag`` 6:1, ``resp`` 8:7, ``last`` 9, zero above
     - RDATA 127:0 to 511:384
   * - 2
     - AXI response, B
     - 1
     - ``is_b`` 0 = 1, ``tag`` 6:1, ``resp`` 8:7, zero above
     - none
   * - 3
     - coherence request
     - 1
     - 128-bit header as presented at the port
     - none
   * - 4
     - coherence snoop
     - 1
     - 128-bit header
     - none
   * - 5
     - coherence response
     - 1
     - 128-bit header
     - none
   * - 6
     - coherence data
     - 5
     - 128-bit header
     - data 127:0 to 511:384
   * - 7
     - stream
     - 5
     - ``keep`` 63:0, ``user`` 95:64, ``last`` 96, zero above
     - TDATA 127:0 to 511:384

Slot rules
~~~~~~~~~~

The packer places messages into slots by these rules, and the receiver relies
on them:

- The slots of one message appear in order, and the messages of one VC appear
  in order. Slots of different VCs may interleave.
- A message may continue from one flit into the next. Its remaining slots are
  then the first slots of that VC in the next payload flit.
- In one beat (8 slots by default, 2 in the small configuration) at most five
  VCs contribute slots.
- In one beat at most one message of each VC ends. This lets every receive
  buffer take one message write per cycle.
- A message is started only while its VC holds a credit (see Credits). An AXI B
  response needs none.

Arbitration
~~~~~~~~~~~

The packer fills one beat of a flit per cycle, handing out slots in order from
the first slot of the beat.

- In one beat a VC may take the rest of its head message and, if its next
  message is queued and a credit covers it, all but the last slot of that
  message. So at most one message per VC ends in a beat, and starting a
  message costs one credit.
- In the last beat of a flit, if no more than one VC may take more than one
  slot, a VC takes at most one slot of its next message. The next flit then
  starts with four or five slots of that message, which fill the first beat
  together with the message after it.
- VCs 4 and 5 (snoop and response) are served first, one slot each per beat,
  while the flit's fast-path count is below the fast-path cap (4 by default,
  counted over both, a cap of 0 counts as 1). When only one of them is served
  in a beat, the other goes first in the next. A cap written below the count
  of the flit being filled stops the fast path for the rest of that flit, and
  the slots already taken stay in it.
- VCs 0, 1, 2, 3, 6 and 7 follow by weighted round-robin in ring order from
  the turn holder. The holder asks for the rest of its quota and every other
  VC for its weight in slots (5 by default, a weight of 0 counts as 1), never
  more than its legal take. Only the first five VCs with a request are served.
  Room left in the beat goes to the first served VC that can legally take more.
- The first VC that got less than it asked for holds the next turn with the
  rest of its quota. Otherwise the turn passes to the VC after the last one
  served.
- A flit closes after its last beat or after a beat that is not full, and
  messages continue in the next flit. With 8-beat flits it also closes in the
  cycle in which the replay engine accepts the last beat of the previous
  flit, with the beat filled in that cycle.
- With 2-beat flits, a new flit is not started while the previous flit waits
  at its first beat because the replay engine refused that beat in the cycle
  before, nor while the previous flit is still offered and at most one
  message waits to be packed. Messages that arrive in the meantime then share
  the new flit rather than each closing a flit of their own. This matters at
  x16 and x8, where the replay engine takes a beat every 2 or 4 cycles.
- With 8-beat flits, a new flit is not started while the previous flit is
  offered at one of its first five beats and at most one message waits to be
  packed. A message handed to a queue in that cycle counts only when it
  queues behind the one waiting message of its own VC. The three beats left
  are those a 5-slot message needs.
- A message leaves its queue when the beat holding its last slot is accepted.
  At a link reset, every flit not yet accepted is dropped and every message
  still queued restarts from its first slot.

With every VC saturated and credited, every flit carries 15 message slots.
A single 5-slot VC sending alone ends one message in every beat of a
2-beat flit, which is one message per cycle at x32, its port rate.

AXI B responses travel on VC 2 but are stored apart at the receiver, in a
64-entry B store that the 64 write tags bound, and take no VC 2 credit. The
packer starts a B without a credit and does not count it as consumed. The
remote manager hands an R beat to its transmit queue only while a VC 2 credit
is reserved for it, so an R at the head of the VC 2 queue always holds a
credit and a B behind it waits at most for that R to start. A stalled R
stream therefore never blocks the write responses that free write tags.

Lanes
-----

Rows and striping
~~~~~~~~~~~~~~~~~

A row is one cycle of one word on every lane of the map. At width W (32, 16 or
8 logical lanes), flit word ``j`` (bits ``[32j+31:32j]``, ``j`` = 0 to 63)
goes on logical lane ``j mod W`` in row ``j / W`` of the flit, so a flit takes
2, 4 or 8 rows. Beat ``b`` of a flit is flit bits
``[NumLanes*32*(b+1)-1 : NumLanes*32*b]``.

Lane map
~~~~~~~~

A map is a usable-lane mask over the physical lanes, a width and a 4-bit
epoch. Logical lane ``i`` is carried on the ``i``-th usable physical lane in
ascending order. The width is the largest of x32, x16 and x8 that is at most
the number of usable lanes and at most the requested maximum width. With fewer
than 8 usable lanes the direction goes to LINK_DOWN. A physical lane outside
the map (a spare, or a usable lane beyond the width) carries the PRBS pattern
and is checked continuously at the receiver, so it stays a hot-redundant
lane.

Each direction has its own map, owned by its receiving end.

Scrambler and PRBS
~~~~~~~~~~~~~~~~~~

Each logical lane has an additive scrambler on PRBS31, polynomial
x^31 + x^28 + 1. The sequence is ``b[n] = b[n-31] XOR b[n-28]``. Each cycle
advances it by 32 bits, ``b[n]`` to ``b[n+31]``, with ``b[n]`` in word bit 0.
A data word is XORed with those 32 bits. The state is the last 31 bits, with
state bit ``i`` holding ``b[n-31+i]``. On the row after every marker row the
state of logical lane ``l`` is loaded with ``agd_prbs_seed(l)``:

``seed(l) = 0x2B5C3A17 XOR ((l * 0x01357B9D) mod 2^31)``, or 1 where that is
zero.

Data rows are scrambled and advance the sequence. Marker words are not
scrambled and do not advance it.

The PRBS pattern is the same generator on zero data. On a lane outside the map
it is seeded with ``agd_prbs_seed(p)`` of the physical lane ``p`` at reset and
link reset, and runs freely except in marker rows, when the lane sends a spare
marker word instead and the generator holds. In TRAIN every enabled lane
carries the PRBS pattern. The receiver checks it with a self-synchronizing
checker that predicts each word from the 31 bits received before it.
The checker skips a valid spare marker word with the lane's own physical
number and keeps its history over it, except when the word equals the
prediction, because about one clean PRBS31 word in 2^23 has that form and is
checked like any other.

Marker word
~~~~~~~~~~~

.. list-table:: Marker word, bit 0 first
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``sync``
     - 0xB4
   * - 13:8
     - ``lane``
     - logical lane number, or physical lane number when ``spare`` is 1
   * - 14
     - ``spare``
     - the word is sent on a lane outside the map
   * - 18:15
     - ``tx_map_epoch``
     - epoch of the map these lanes are striped under
   * - 22:19
     - ``rx_map_epoch``
     - epoch the sending end's own receiver is aligned on
   * - 23
     - ``rx_ready``
     - the sending end's own receiver is aligned and accepts flits
   * - 31:24
     - ``crc``
     - CRC-8 of bits 23:0

The CRC-8 has polynomial x^8 + x^2 + x + 1 (0x07), initial value 0, no
reflection and no final XOR, and takes bit 23 first. A marker word is valid
when ``sync`` and ``crc`` match.

A retrain word has the same layout with ``sync`` 0x4B, ``spare`` 0 and
``rx_ready`` 0, and bits 22:19 carry the retrain ``cause`` (coded as in the
RETRAIN message) in place of ``rx_map_epoch``. A retrain word is valid when
``sync`` and ``crc`` match. The two sync values differ in all eight bits, so
it takes eight bit errors to turn one kind of word into the other.

The marker carries two epochs because the two directions have independent
maps. ``tx_map_epoch`` describes the lanes the word travels on, and
``rx_map_epoch`` with ``rx_ready`` reports the reverse direction. Without the
second field, two directions changing their maps at once could each wait for a
ready status that the other end can only send for its own epoch.

Marker rows
~~~~~~~~~~~

A marker row is one cycle in which every lane of the map sends its marker word
and every enabled lane outside the map sends a spare marker word. Marker rows
always sit between flits.

- In ALIGN the lanes carry one marker row and then 31 rows of scrambled zeros,
  a period of 32 rows. The first row after entering ALIGN, after a map change
  and after a link reset is a marker row.
- In ACTIVE marker rows come in runs of at least two. A run is sent on
  entering ACTIVE, after a link reset, at the first flit boundary after 4,096
  rows since the last run, and at the next flit boundary after a flit from the
  far end arrives with ``marker_req`` set. A flit boundary at which the
  distributor is offered no flit is also filled with marker rows. A retrain
  due on entering ACTIVE may follow the first marker row of the entry run.
- A receiver sets ``marker_req`` in the next trailer after a marker error on a
  lane of its map while its direction is ACTIVE, and once per streak of CRC
  failures, after the second consecutive failure. A CRC-good flit ends the
  streak.

- A transmitter that leaves ACTIVE for RETRAIN sends two retrain rows at the
  flit boundary, after the flit in progress and before the first PRBS row. In
  a retrain row every lane of the map sends its retrain word with the epoch of
  the map and the cause of the retrain, and every enabled lane outside the map
  sends a spare marker word. Retrain rows are not sent on any other change of
  mode.

Payload bandwidth is therefore at most 15/16 x 4,096/4,098 = 93.7% of the raw
lane capacity.

The ALIGN spacing of 32 rows is more than twice the skew bound. A lane 6 words
late must not be mistaken for one 2 words early. The runs in ACTIVE let the
receiver tell a flit from ALIGN filler: a flit only ever follows two or more
marker rows.

Deskew and alignment
~~~~~~~~~~~~~~~~~~~~

The receiver has a 16-word FIFO per physical lane and absorbs up to 8 words of
skew between any two lanes of the map. A marker word is valid for a lane of
the map when its ``sync`` and CRC-8 match, ``spare`` is 0 and ``lane`` is the
lane's logical number.

- The hunt starts after 9 cycles in which no lane of the map shows a marker
  word. Each lane then holds the first valid marker of the map's epoch, and
  every lane is released together once each lane of the map holds one.
- A lane holding more than 8 words behind its marker while another lane holds
  none is an overflow. Overflow wins over release, so a skew of 9 words
  always overflows. Every FIFO is flushed and the hunt restarts. The link
  manager retrains the direction after 4 overflows.
- At an overflow the receiver names the lanes it blames. A lane of the map
  counts as holding when it held its marker in the cycle before the overflow,
  so a marker that arrives in the overflow cycle counts as late. When fewer
  than half of the map's lanes hold, the holding lanes are early and are
  named. Otherwise the lanes that do not hold are late and are named. A
  single late or early lane is therefore always the lane named.
- A lane named by 2 overflows within one bring-up or retrain is marked failed
  like a lane over its error threshold, and the direction retrains at once.
- A row is a marker row when more than half of the map's lanes show a valid
  marker. Every row is checked. Each lane of the map without a valid marker
  in a marker row counts a marker error. ``rx_ready`` and ``rx_map_epoch`` of
  the far end are taken bit by bit by majority over the valid markers.
- A flit starts on the row after a run of two or more marker rows whose last
  row carries the map's epoch by majority. Flits then follow back to back,
  64/W rows each, until the next marker row. Rows after a lone marker row are
  filler and are never delivered. A marker row seen inside a flit ends that
  flit.
- A row is a retrain row when more than half of the map's lanes show a valid
  retrain word with their logical number and the map's epoch. The receiver
  stops framing at the first retrain row, which ends a flit in progress like a
  marker row, and frames nothing more until the direction leaves ACTIVE or the
  lanes realign. A receive
  direction in ACTIVE enters RETRAIN on it, with the cause taken bit by bit by
  majority over the valid retrain words. A retrain row carries no receiver
  status and counts no marker error.
- A lane has slipped when it misses its marker in a row of a run and shows it
  in the row just before or just after the run. An empty FIFO on a lane of the
  map while aligned counts too. This is the Misaligned condition: every FIFO
  is flushed and the direction realigns. A slip of three or more words shows
  only as marker errors, which lead to a retrain through the lane error
  threshold.
- A flit that framing loses before its last row is cut. This happens at a
  marker or retrain row inside the flit, a flush, a slip, or when the
  direction leaves ACTIVE. The flit is completed with zero beats marked as
  cut, so everything downstream sees whole flits, and the receiver drops it
  unchecked (see Receiver).
- PRBS errors on a lane count only while its checker was locked before the
  word. A checker locks after 8 clean words in a row and unlocks after 8
  errored words in a row or while the lane's valid is low. A word of all
  zeros is an error, so a cut or stuck lane never passes the PRBS test. A
  lane outside the map that goes stuck or dead therefore adds the errors of
  at most 8 words to its counter and then stops counting until it locks
  again.
- While its receive direction is in TRAIN or RETRAIN, a checker also unlocks
  after 8 skipped spare marker words in a row, and it counts no error for
  them. During the PRBS test the far transmitter sends at most its two
  retrain rows in a row, so a spare stuck on one of its own spare marker
  words stays unlocked and fails the test. In ALIGN and ACTIVE such a spare
  keeps its lock and counts nothing, so it is found at the next TRAIN of its
  direction. A clean spare that meets a longer run of marker rows in RETRAIN,
  from a far transmitter still in ACTIVE, locks again on the next 8 PRBS
  words.
- A lane of the receive map counts PRBS errors only while its direction is
  in TRAIN. In RETRAIN its checker already runs, but the far transmitter
  sends flits until the retrain request reaches it, and the checker errors on
  those words are not counted. Lanes outside the map still count in RETRAIN,
  because they carry the PRBS pattern throughout.
- A lane whose valid falls from one word to the next counts a valid-drop
  error.

Link states
-----------

Each direction has its own state at each end. The transmitting end and the
receiving end of a direction move through the same sequence.

.. list-table::
   :header-rows: 1

   * - State
     - Lanes carry
     - Ports
   * - RESET
     - nothing (valid low)
     - ready low
   * - PARAM
     - nothing; HELLO and PARAM are exchanged on the sideband
     - ready low
   * - TRAIN
     - PRBS on every enabled lane for the PRBS test time (512 clocks by default)
     - ready low
   * - ALIGN
     - marker rows every 32 rows under the new map, scrambled zeros between, no flits
     - ready low at bring-up; during a retrain the ports stay open and the queues fill
   * - ACTIVE
     - flits back to back, marker rows between them
     - ready as queues allow
   * - RETRAIN
     - as TRAIN, then ALIGN, for one direction
     - as in ALIGN
   * - LINK_DOWN
     - nothing
     - coherence and stream ready low; AXI completes with SLVERR

LINK_DOWN causes are 1 (parameter mismatch, both directions), 2 (fewer than 8
usable lanes, receive direction) and 3 (sideband failed, both directions). The
first cause is kept.

The ports of a stack open once both directions have reached ACTIVE for the
first time after reset or after a link reset (``link up``) and a credit count
has arrived for every VC of the stack, so that a message taken at a port can
leave at once. A retrain of one
direction does not close the ports: messages wait in the queues and the
replay buffer until the direction is ACTIVE again.

Bring-up
~~~~~~~~

1. After reset each end sends HELLO with ``just_reset`` set, its die ID and
   version 1, then PARAM. A HELLO that the end sends later, again in PARAM or
   at a link reset, has ``just_reset`` clear. A sideband retransmission
   repeats its HELLO unchanged but for ``out_of_step``. PARAM is complete when both own messages are
   acknowledged and the far HELLO and PARAM have arrived. Every PARAM field
   (lane count, spare count, seq width, replay depth, receive buffer depth)
   and the HELLO version must match. A mismatch puts both directions in
   LINK_DOWN with cause 1.
2. Both directions enter TRAIN and every enabled lane carries PRBS. The
   receiver waits until every candidate lane has locked (at least 16 clocks),
   or for the PRBS test time (512 clocks by default), then counts PRBS errors
   per lane from 0 for the PRBS test time. A lane is usable when its checker
   has locked, its error count is at most the threshold, it is not disabled
   by software and it has not been marked failed.

   At bring-up the far transmitter can enter TRAIN up to a sideband exchange
   later, so the wait is longer. Each attempt counts the clocks of its wait
   from 0, in TRAIN as in RETRAIN. The wait ends once every candidate lane
   has locked, but not before clock 16. Otherwise it ends in clock t plus the
   PRBS test time, where t is the first clock from clock 16 on in which a
   candidate lane is locked, and at the latest in clock PRBS test time plus
   sideband timeout (2,112 by default). The long wait applies at bring-up,
   to every attempt after a failed one and to a receive direction leaving
   LINK_DOWN.
3. The receiving end computes its map and sends MAP. The width is the largest
   of x32, x16 and x8 that fits the usable lanes, the maximum width and the
   lane count, and the mask holds exactly the lowest W usable lanes. The epoch
   is the previous one plus 1, and it is kept across a link reset. The first
   MAP after reset carries epoch 1. The receiver keeps ``rx_ready`` low and
   enters ALIGN on the new map.
4. The transmitting end, on MAP, finishes the flit in progress and enters
   ALIGN under the new map. Flits that have not started on the lanes when the
   distributor leaves ACTIVE are dropped. The sequenced ones among them are
   resent by the replay in step 6 with fresh trailers.
5. When every lane of the new map shows the new epoch, the receiver releases
   the lanes and raises ``rx_ready`` with the new epoch in its markers and
   trailers. If it is not aligned one sideband timeout after MAP was
   acknowledged, or after 4 overflows, it retrains.
6. The transmitter leaves ALIGN only on ``rx_ready`` naming the epoch its
   distributor has applied, never on a stale one. It then replays every
   unacknowledged flit from the oldest and resumes new flits.

No flit is ever striped under maps that disagree between the two ends, because
the transmitter sends flits only after the receiver has reported the same
epoch. With fewer than 8 usable lanes after 4 TRAIN attempts the receive
direction goes to LINK_DOWN with cause 2.

Map change, repair and retrain
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A retrain of a direction is started by 8 consecutive CRC failures at its
receiver, replay escalation at its transmitter, the Misaligned condition, a
lane of the map failed on its error count, a lane failed by overflows, a far-end
request or software. The
receiving end owns the map, so a trigger at the transmitting end is sent as a
retrain request (``SbRetrain``) to the receiving end. The direction reruns
TRAIN, so a cut or stuck lane fails the PRBS test and a spare replaces it, or
the width degrades. Steps 3 to 6 of bring-up then follow.

Each lane has an error count of its own, apart from LANE_ERR. It counts only
in the PRBS test and while the direction is ACTIVE, and it starts from 0 in
both, so the errors of a PRBS test decide the map and nothing else. A lane is
marked failed when its count rises above the threshold while the direction is
ACTIVE, that is, on errors counted since the direction entered ACTIVE. This
holds for a spare outside the map as for a lane of the map, and after the PRBS
test of every bring-up and retrain. A failed lane stays out of every map,
whatever its PRBS result, until software clears the mark or the adapter is
reset. A failed lane of the map starts a retrain, and the new map is computed
without it. A lane outside the map that passes its threshold is marked failed,
and no direction retrains.

Flit-layer state survives a retrain: seqs, the replay buffer, the expected
seq and the credit counts. MAP carries no seq. On resuming, the transmitter
replays every unacknowledged flit from the oldest, and the receiver drops the
duplicates silently. A seq carried in MAP would be stale on arrival, because
the frame takes about 600 cycles while flits keep flowing.

When both ends request a repair in the same cycle, each direction retrains
once on its own and each epoch goes up by 1. When the receiver and the
transmitter of one direction trigger together, the direction retrains once. The two map changes are independent because the marker carries both
epochs. When both directions retrain at once, each completes on its own.

A retrain started at the transmitting end reaches the far receiver in-band.
The transmitter sends its retrain rows before the first PRBS row, and the far
receiver enters RETRAIN on them, so it never frames a PRBS row as a flit. The
``SbRetrain`` that follows still goes out, and it is what starts the retrain
when the retrain rows are lost.

A transmit direction sends PRBS from the cycle it enters RETRAIN, after its
two retrain rows when it leaves ACTIVE, also while it waits for the ACK of
its own request. A MAP that reaches it in that wait ends the wait. The
direction enters ALIGN on that map, which the far receiver computed from this
PRBS, and the ACK that follows changes nothing. This happens when the far
receive direction retrained at the same time, for example on CMD ``retrain``
at both ends, and the own request needed a retransmission.

Each ``SbRetrain`` names the directions it asks for, and ``tx_epoch`` gives
the epoch of the sending end's transmit map when the retrain was triggered.
The receiving end takes a request for its receive direction only while that
direction is ALIGN or ACTIVE on the map of epoch ``tx_epoch``, and the retrain
then has the request's cause. A request taken in ALIGN comes from a far
transmitter that had already taken the new map and has retrained since (on CMD
``retrain``, for example), so it no longer sends the ALIGN rows and the
receiver would otherwise wait for its alignment timeout. Any other request was
made under a map that a retrain has replaced since, or is replacing, so it is
dropped. This holds for a request delayed by sideband retransmissions past the
end of the retrain it asked for. A lane disabled at the transmitter that is
still in the new map triggers a new request once the direction is ACTIVE
again. A request for the transmit direction is taken in ALIGN and ACTIVE
whatever its epoch, because the far receiver waits for its acknowledgment
before it trains, so it cannot outlive its retrain.

Software changes a map through ``max_width`` and ``LANE_DISABLE``, under
traffic and without a link reset. A change of ``max_width`` retrains the
receive direction of this end, down or back up, and the new map is computed
under the new limit. Nothing happens when the effective limit (``max_width``
capped at the lane count) stays the same. A software map change retrains a
direction only from ACTIVE. A change made while the direction is in TRAIN,
RETRAIN or ALIGN retrains it once it reaches ACTIVE, unless the map computed
in TRAIN already holds the new limit and leaves the disabled lanes out.
Disabling a lane is a repair request, handled per direction:

- A disabled lane in the receive map of this end retrains the receive
  direction, and the new map leaves the lane out.
- A disabled lane in the transmit map retrains the transmit direction. The
  transmitter sends ``SbRetrain`` to the far receiver, as on replay
  escalation. The lane stays enabled while the direction is ALIGN or ACTIVE
  and while the distributor still applies ACTIVE, so no flit loses a lane. It
  is off from RETRAIN on, so it fails the far PRBS test.
- A disabled lane outside both maps is switched off at once, and no direction
  retrains.

Enabling a lane again changes no map. The lane comes back at the next retrain
of each direction. A retrain for a map change, at either end of the direction,
has cause 3 (lane errors). An end that retrains its receive direction asks the
far end for its transmit direction only, and an end that retrains its transmit
direction asks for the far receive direction only. CMD ``clear_failed`` drops
every failed-lane mark.

CMD ``retrain`` retrains every direction of the end that is in ALIGN or
ACTIVE, with cause 4. A direction in TRAIN or RETRAIN is already training and
ignores the command. The ``SbRetrain`` that follows names exactly the far
directions that pair with the retrained ones: ``far_tx`` when the receive
direction retrained and ``far_rx`` when the transmit direction did. No
``SbRetrain`` goes out when neither did, and each retrained direction trains
only after a request naming it has been acknowledged. The one exception is a
command that takes the receive direction out of LINK_DOWN (see Leaving
LINK_DOWN). It retrains no other direction and sends no ``SbRetrain``,
whatever the state of the transmit direction. Directions in ALIGN are
included for two reasons:

- The far transmitter takes the request for its direction in ALIGN and then
  waits in TRAIN for a new MAP, so a receive direction that stayed in ALIGN
  would leave the link without flits in either direction.
- A transmitter that stayed in ALIGN would send ALIGN rows to a far receiver
  that retrains on the request. Scrambled zeros pass the PRBS test, so that
  receiver would send a new MAP with no PRBS row sent at all.

The link manager sends its messages one at a time in this order: HELLO,
PARAM, MAP, the ``SbRetrain`` of CMD ``retrain``, the ``SbRetrain`` of a
receive retrain, the ``SbRetrain`` of a transmit retrain. A MAP owed when a
retrain of any cause starts therefore goes out before the ``SbRetrain``, so
the far transmitter is in ALIGN on the map when the request reaches it, and
it retrains from ALIGN instead of ignoring the request in TRAIN.

A retrain of a direction has one cause at each end. The end that triggers it
uses its own cause (0 CRC, 1 replay, 2 alignment, 3 lane errors, 4 software),
and the far end uses the cause of the retrain rows or of the ``SbRetrain``
that started its part of the retrain. A retrain out of LINK_DOWN has cause 4.

A transmit retrain for a disabled lane costs what any retrain started at the
transmitter costs. Flits that have not started on the lanes are dropped and
resent by the replay when the direction resumes. No flit is striped over a lane
that is switched off, because the lane goes off only after the distributor has
left ACTIVE.

Leaving LINK_DOWN
~~~~~~~~~~~~~~~~~

While either direction of an end is in LINK_DOWN, ``link_up`` of that end is
low. The coherence and stream readies are therefore low and the AXI
subordinate completes with SLVERR.

A parameter mismatch and a failed sideband hold until reset, so a LINK_DOWN of
cause 1 or 3 is left only by reset and CMD ``retrain`` has no effect on it.
A LINK_DOWN of cause 2 is left by CMD ``retrain`` at the end whose receive
direction is down:

- The receive direction goes straight to TRAIN. It waits for lock as at
  bring-up and again has 4 attempts before it returns to LINK_DOWN with
  cause 2.
- This counts as one retrain in ``retrain_count`` and raises the retrain
  event. No ``SbRetrain`` is sent and the transmit direction of the same end
  is not retrained.
- The far transmitter has been in TRAIN since the receiver asked it to
  retrain, and it follows the new MAP into ALIGN.
- No link reset takes place. Seqs, the replay buffer and the credit counts
  are kept as in any retrain, and the map epoch goes up by 1.
- Failed-lane marks are kept, so software normally writes ``clear_failed``
  together with ``retrain``.

A link reset leaves a receive direction in LINK_DOWN of cause 2. CMD
``retrain`` at that end still brings it up.

A transmitter leaves ALIGN only on the far receiver's status, which travels in
the markers and trailers of the other direction. When both receive directions
are down, which is the usual case after a cut, a transmitter waits in ALIGN
until the other end has also left LINK_DOWN, so CMD ``retrain`` must be
written at both ends. ``link_up`` rises as at bring-up, once both directions of
the end are ACTIVE.

``down_cause`` keeps the first cause until the receive direction leaves
LINK_DOWN on CMD ``retrain``, and reads 0 from the next cycle on. A later
LINK_DOWN, including one at the end of the retrain just started, records its
own cause.

Link reset
~~~~~~~~~~

A HELLO with ``just_reset`` received while the local end is past PARAM means
the far adapter was reset. The local end then performs a link reset:

- the distributor, the deskew FIFOs and the replay buffer are flushed and the
  seqs restart at 0;
- unacknowledged flits are dropped and counted as possibly lost
  (``LOST_FLITS``); their messages may be lost, never duplicated;
- messages already accepted into a receive buffer are still delivered, except
  those of the AXI VCs 0 to 2 (see AXI4 bridge);
- each receiver restarts each VC's freed count at the number of entries free
  at that moment, and each transmitter holds no credit until the first count
  of the new session arrives;
- a message partly packed into a dropped flit restarts from its first slot,
  and the transmit queues of VCs 0 to 2 are emptied;
- every own sideband message not yet acknowledged is dropped and not sent
  again, except HELLO and PARAM. A PARAM already queued or in flight is kept
  and is not queued again, so a repeated HELLO changes nothing;
- bring-up follows from PARAM.

A reset of one adapter alone is seen by the far end only through the sideband
HELLO. While the reset adapter is in reset, its outputs are at their reset
values, its lanes carry nothing and its ports accept nothing. When both
adapters leave reset in the same cycle, the HELLOs cross, each end acts on
exactly one HELLO, no link reset happens and bring-up proceeds. In PARAM, a
HELLO with ``just_reset`` that arrives after the own HELLO was acknowledged
makes the end send HELLO again, and PARAM again unless its own PARAM is still
queued or in flight.

Past PARAM, a HELLO without ``just_reset`` comes from a far end that
restarted on a repeated copy of the local HELLO. It is acknowledged and causes
no link reset. A far PARAM that has arrived is cleared only by a far HELLO
with ``just_reset``.

Go-back-N
---------

Transmitter
~~~~~~~~~~~

- Seqs are 10 bits. Payload flits and sequenced empty flits take the next seq
  and a replay buffer entry. At most 128 flits are unacknowledged. When the
  buffer is full, new flits stop and idle flits go out.
- ACK ``n`` frees every entry up to and including ``n``. NAK ``n`` frees up to
  ``n`` and replays from ``n+1``, starting after the flit in progress.
- An ACK or NAK of ``n`` is taken when ``(n - oldest + 1) mod 1,024`` is at
  most the number of unacknowledged flits, where ``oldest`` is the oldest
  unacknowledged seq. ``oldest - 1`` is therefore accepted and changes
  nothing, the newest seq sent is accepted, and anything else is ignored and
  counted (``ACK_OUT_OF_WINDOW``).
- The receiver repeats its NAK in every trailer while its episode is open. The
  transmitter acts on a NAK only when the previous trailer it took was not a
  NAK of the same ``n``, so one episode causes one replay.
- While replaying, new flits stop. A replay sends the entries from the first
  one to replay up to the newest, then new flits resume. The transmitter
  commits to an idle flit only in the last cycle in which it still reaches the
  lanes at the boundary, so a payload flit that becomes ready before then is
  sent at that boundary. A replay that becomes due in that last cycle waits
  for the next boundary, and the idle flit fills the gap.
- A NAK or a timer expiry only raises a replay request. At the next flit
  boundary the replay starts from the registered ACK state, so an ACK that
  arrives in the same cycle as the request is never overtaken. An ACK or NAK
  that frees the entry under the replay pointer moves the pointer to the
  oldest remaining entry, and a running replay that the ACK has passed
  continues from there.
- The replay timer counts while entries are unacknowledged and both
  directions are ACTIVE. It is cleared on ACK progress, when nothing is
  unacknowledged, at the start of every replay and while either direction is
  not ACTIVE. It expires when it reaches the replay timeout (1,024 clocks by
  default), and every expiry replays all unacknowledged flits.
- Expiries are counted from the last ACK progress. An expiry that finds the
  escalation limit (4 by default) already counted requests a retrain, so with
  the default the request comes at the fifth expiry. The count is cleared on
  progress, at link reset and while either direction is not ACTIVE.
- At each flit boundary the transmitter sends, in order of preference, a
  replayed flit, a new payload flit, a sequenced empty flit if a configuration
  switch is due, or an idle flit.
- After a map change or retrain the transmitter replays every unacknowledged
  flit from the oldest, at the first boundary in ACTIVE.

Receiver
~~~~~~~~

- A flit whose CRC fails is dropped. If no episode is open, an error episode
  opens with one NAK. A poisoned flit fails its CRC (see Poison).
- A cut flit is dropped unchecked. It counts no CRC error, opens no episode
  and leaves the count of consecutive CRC failures as it is. It is recovered
  like any lost flit, by the NAK of the next flit that arrives ahead or by the
  replay after the retrain.
- A CRC-good flit with the expected seq is accepted. The expected seq
  advances and an open episode closes.
- A CRC-good flit whose seq is 1 to 511 ahead of the expected one, modulo
  1,024, is dropped and opens an episode if none is open.
- A CRC-good flit whose seq is 1 to 512 behind the expected one is a
  duplicate. It is dropped silently: no NAK, no episode. The protocol never
  lets a duplicate fall more than 128 behind.
- The ACK, NAK, credit and status fields of every CRC-good flit, idle or
  duplicate included, are passed to the local transmitter.
- Consecutive CRC failures are counted. When the count reaches the retrain
  limit (8 by default) a retrain is requested and the count restarts. Any
  CRC-good flit clears the count.
- While an episode is open, every trailer the local transmitter sends carries
  ``nak`` 1 with ``ack_seq`` = expected seq minus one. Each episode counts one
  NAK (``NAKS``).

Poison
~~~~~~

Error injection (CMD ``poison``) sends the first transmission of the next
new sequenced flit with its CRC inverted. A replayed copy is never poisoned,
because the far receiver may already hold its seq from an earlier copy and
would then count nothing. The receiver tells a poisoned flit from a flit hit
by bit errors by its CRC field:

.. list-table::
   :header-rows: 1

   * - CRC field
     - Flit
     - At the receiver
   * - the CRC
     - good
     - as in Receiver
   * - the CRC inverted
     - poisoned
     - a CRC failure
   * - the CRC XOR 0xFFFF0000
     - repeat
     - a CRC-good flit if its seq is the poisoned seq or behind the expected
       seq, otherwise a poisoned flit
   * - any other value
     - bad
     - a CRC failure

A poisoned flit is a CRC failure in every respect. It is dropped, its trailer
is not taken, it opens an episode if none is open, it counts toward the
retrain limit and it counts one CRC error. Its seq can be read, though, and
unless it is behind the expected seq the receiver keeps it as the poisoned
seq. A later poisoned flit replaces the poisoned seq. It is cleared when a
flit with that seq is accepted and at link reset.

Every copy sent on a NAK or a timer expiry carries its good CRC, so a poison
request normally gives one CRC error at the far receiver and one replay.

A request is held until a poisoned flit starts on the lanes:

- A request taken during a replay waits for the first new flit after it.
- A request taken while the transmit direction is not ACTIVE poisons the first
  new flit sent after the direction is ACTIVE again.
- A poisoned flit that the distributor drops because the direction has left
  ACTIVE never reached the far receiver. The transmitter restores the request
  and does not keep the seq of the dropped flit, so no repeat is sent for it.
  The request then poisons the first new flit sent after the direction is
  ACTIVE again.
- A request taken while another one is held merges with it.
- A link reset cancels a request, held or on its way.

Once the poisoned flit has started on the lanes, the transmitter keeps its seq
until it is settled by either of:

- a NAK of the seq before it, which shows that the far receiver failed the
  poisoned copy;
- an ACK or NAK that frees the flit, which shows that the far receiver has
  taken a copy.

If the transmit direction leaves ACTIVE and resumes with the seq kept, the far
receiver may have checked the poisoned copy before its NAK was lost, or
dropped the copy unchecked because it left ACTIVE first or cut the flit. This
holds for a retrain started by CMD ``retrain`` at this end as well, because
the far receiver may have left ACTIVE on its own before the flit reached it.
The transmitter cannot tell which, so it sends the replayed copy of that seq
as a repeat (CRC XOR 0xFFFF0000) and keeps the seq again as for the poisoned
copy. A far receiver that counted the poisoned copy holds it as its poisoned
seq and takes the repeat as a good flit. One that never checked it counts the
repeat as the poisoned flit. Only a NAK or ACK of the two kinds above, taken
before the copy goes out, cancels the repeat, and the copy is then sent with
its good CRC. A repeat that the distributor drops because the direction left
ACTIVE again is sent again after that retrain.

A second request taken after the first has started on the lanes poisons the
next new flit. The transmitter then follows the newer seq only, and a
repeat not yet sent for the older seq is dropped.

The CRC errors counted at the far receiver are therefore:

- exactly one per poisoned flit when no copy of it takes a bit error, for the
  poisoned copy or for the repeat but never both. Requests that merge before
  the flit starts give one poisoned flit;
- two when the poisoned copy also takes a bit error and both directions
  retrain before the NAK returns. The copy is then a bad flit whose seq cannot
  be read, and the repeat that follows counts the poison;
- two when the poisoned copy was counted and the repeat takes a bit error,
  because the repeat is then a bad flit. A repeat with a bit error after a
  poisoned copy dropped unchecked counts one.

Credits
-------

Credits are per VC and count receive buffer entries, one message each. Each
receiver keeps a 12-bit cumulative count of freed entries per VC. It starts at
the buffer depth (every entry free) and grows by one for every message that
leaves the buffer at a port.

Every idle flit carries the counts of all eight VCs in slot 0, the count
of VC ``v`` in bits ``[12v+11:12v]`` and zero in bits 127:96. They are stamped
at transmission like the trailer, and the receiver of a CRC-good idle flit
takes each of them by the same rule as a trailer count. After a link reset or
at bring-up the first idle flit therefore restores every VC's credit at once,
instead of one VC per flit. Slot 0 carries the counts as they stand when the first
beat is stamped, and the trailer carries its VC's count as it stands when the
last beat is stamped, so the trailer count can be the newer of the two.

In addition one VC's count goes into every trailer. After VC ``a`` has been sent, the next
VC offered is the first one after ``a`` whose count changed since it was last
sent. If none changed, ``a + 1`` is offered. At reset every VC counts as
changed.

Each transmitter keeps a cumulative consumed count per VC, one per message
started, and a limit, the last advertised count it took. It starts a message
only while consumed + 1 does not pass the limit, modulo 4,096. An AXI B
response is neither checked nor counted, because it never takes a receive
buffer entry. A count from
the far end is taken when it is 1 to 2,047 ahead of the limit (or no limit is
held yet) and at most the buffer depth ahead of consumed. A newer count beyond
that is an over-grant: it is ignored. A conforming far end never sends one, so
no register counts it, and an assertion of the adapter flags it in simulation.
Stale, equal or older counts are dropped silently. Lost, replayed or delayed trailers therefore cannot
over-grant, and the counts resume by themselves after any retrain or
reconfiguration.

A VC's credits are all returned when a limit is held and the limit equals
consumed plus the buffer depth. The far buffer then holds none of that VC's
messages.

A message that arrives at a full receive buffer is a credit overrun: it is
dropped, logged and raises an interrupt. A buffer counts as full when no entry
is free at the write, even if a message leaves in the same cycle. The receiver
never backpressures the link.

At a link reset each receiver's counts reload from the free entries for
``FlitBeats + 8`` cycles, so messages of flits accepted just before the reset
land first, and far counts are ignored meanwhile. Each transmitter's consumed
count restarts at 0 with no limit until the first count of the new session
arrives. A partly assembled message at the receiver is dropped, and a flit cut
by the reset is never delivered.

AXI4 bridge
-----------

The AXI stack is a local subordinate (``axi_sub_req``, ``axi_sub_rsp``) at one
end and a remote manager (``axi_mgr_req``, ``axi_mgr_rsp``) at the other. Both
ends have both, so transactions flow each way independently. A transaction
taken at A's subordinate is issued by B's manager with the same ID, address,
length, size, burst, lock, cache, protection, QoS, region and user fields,
and its responses come back to A's subordinate with the response codes the
far fabric gave.

Subordinate
~~~~~~~~~~~

- It takes FIXED, INCR and WRAP bursts of 1 to 256 beats at every size up to
  64 bytes. Addresses, sizes and strobes pass through unchanged, so narrow
  and unaligned transfers are the far fabric's to interpret.
- Each AW and AR takes a 6-bit tag from the write or read free list. AWREADY
  and ARREADY drop only while no tag of their kind is free, so 64 reads and 64
  writes can be outstanding. A tag returns to its list once two things have
  happened: the response of its transaction has arrived from the far end,
  delivered or discarded, and the last R beat or the B of the transaction,
  real or SLVERR, has been taken at the port. An AW or AR can take the tag
  from the third cycle after the later of the two, because the list picks its
  next tag a cycle ahead from registered state. In normal operation the later
  one is the handshake at the port. With every tag of a kind in use, AWREADY
  or ARREADY therefore rises no earlier than that third cycle.
- AW and AR share the VC 0 transmit queue, so together they take one request
  per cycle. When both are presented and both can go, they alternate.
  In LINK_DOWN an AW and an AR may be taken in the same cycle.
- Write data may come before its address. While the link is up, WREADY stays
  high until 4 W beats are held ahead of their AW. W beats are sent in AW
  order, each as one VC 1 message with the tag of its burst. WREADY stays
  high while an AW that was taken still owes W beats, whatever the link
  state.
- Every W beat and every R beat travels as its own message, so a burst is
  split at flit boundaries like any other message stream.
- R beats are returned in the order they arrive. The far manager keeps the
  per-ID order of its fabric, so per-ID order holds at the port, and beats of
  different IDs may interleave. B responses are returned in arrival order from
  the B store.
- An exclusive access (AxLOCK set) passes through like any other. The far
  fabric's exclusive monitor decides, and EXOKAY or OKAY comes back
  unchanged.
- A read and a write to one address may be in flight at once. AXI orders
  nothing between them, and neither does the bridge.

Manager
~~~~~~~

- It issues each request with its original ID and every field of the
  message. AWs leave in arrival order and ARs leave in arrival order. Both
  kinds share VC 0, and the manager holds up to two of each kind, so a
  request waits behind one of the other kind only while that kind's two
  places are taken. The request presented at the fabric is one of the two.
- It keeps one list of tags per ID for reads and one for writes, with 64
  entries in all of each kind. An R beat or a B of ID ``i`` belongs to the
  oldest transaction of ID ``i`` of its kind, and RLAST or the B removes it.
  No reorder buffer is needed.
- W beats are issued in the order they arrive. WVALID of a burst rises no
  earlier than AWVALID of that burst, possibly in the same cycle, and does not
  wait for AWREADY, so the fabric may take W beats before their AW.
- R beats become R messages in the order the fabric returns them, with beats
  of different IDs interleaved as they came.
- An R beat goes into the VC 2 transmit queue only while ``credit_avail`` of
  VC 2 exceeds the number of R messages the manager has handed over that have
  not started (see Arbitration). That count restarts at 0 at a link reset.
- A B goes ahead of an R waiting in the manager. RREADY is low while two R
  beats wait in the manager and BREADY while two B responses wait. A B
  therefore waits only for a full VC 2 transmit queue, never for an R without
  credit.
- Every channel moves one beat per cycle.
- The manager reports idle when no transaction is outstanding at its fabric
  and it holds no message.

Link down, link reset and stack disable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- In LINK_DOWN the subordinate completes every outstanding transaction and
  every new one with SLVERR: a read with its full number of beats and RLAST,
  a write once all its W beats have been taken. A new transaction in
  LINK_DOWN takes no tag and sends no message. The tags of the outstanding
  ones stay allocated, and their real responses are discarded when they
  arrive. The handshake of an SLVERR completion returns no tag by itself. The
  tag returns from the third cycle after its real response is discarded, or
  after the handshake when the response was discarded first. A write burst cut
  by LINK_DOWN is completed on the link with W messages carrying WSTRB 0 and
  zero data. These go out as the VC 1 queue takes them, and the fabric's
  remaining W beats of the burst are taken and dropped.
- Responses that have already reached the port are delivered with their own
  codes: the B responses in the B store and up to nine R beats in the R
  output queue. A read cut in mid-burst therefore returns its first beats as
  they came and the rest as SLVERR with zero data. Completions of one ID keep
  request order, and transactions taken in LINK_DOWN complete after every
  outstanding one.
- In LINK_DOWN, AW and AR are taken whatever the stack enable, unless the
  subordinate has closed on ``quiesce_req`` (see below). A read waits for room
  in a 4-entry completion queue and a write for room in the 64-entry queue
  that orders W beats.
- After a software retrain out of LINK_DOWN, AWREADY and ARREADY stay low
  until every tag allocated before, of either kind, has had its response
  returned and discarded, and every SLVERR completion has been taken. An old
  response therefore never completes a new transaction. They rise no earlier
  than the third cycle after the last of these discards and handshakes.
- At a link reset the transmit queues and receive buffers of VCs 0 to 2 and
  the B store are emptied at both ends, including messages that land in the
  credit reload window. A message handed to a transmit queue in the cycle of
  the link reset is emptied with it. A message taken from a receive buffer in
  that cycle was delivered before the reset, and the buffer reports its full
  depth free from the next cycle on. The subordinate completes every outstanding
  transaction with SLVERR as above and frees every tag at once, because no
  response of the old session can reach it. A B already presented on the B
  channel and the R beats in the R output queue are still delivered. Request
  and W messages not yet in the transmit queues are dropped, none is offered
  in the cycle of the link reset, and the rest of a cut write burst's W beats
  are taken at the port and dropped. W beats held ahead of their AW are kept
  for that AW. AWREADY and ARREADY stay low until every
  SLVERR completion has been taken, and rise no earlier than the second cycle
  after the last one. The freed tags play no part in this wait.
- In the link reset cycle the manager takes nothing from VCs 0 and 1 and
  hands nothing to VC 2. It drops every request and W beat it holds that is
  not yet presented at the fabric. An AW or AR already presented stays until
  the fabric takes it.
- The manager closes every write burst whose AW was presented before the
  reset. A W beat presented in the reset cycle completes unchanged. Every
  later beat of those bursts carries WSTRB 0 and WDATA 0, and the last of
  them carries WLAST, so each burst has its full AWLEN + 1 beats.
- The responses of every transaction presented before the reset are taken
  with RREADY and BREADY high and dropped, and so are the responses held in
  the manager at the reset. None reaches the link.
- The manager's ``drained`` falls in the cycle after the reset and rises once
  every such transaction has had its last R beat or its B taken and every
  old burst is closed. Until then it takes nothing from VCs 0 and 1, so an
  old response never completes a new transaction. A further link reset
  during the drain drops what the manager holds in the same way, and the
  drain goes on.
- The subordinate closes AW and AR in the cycle it raises ``quiesce_req`` of
  the AXI stack, in every link state. An AW or AR waiting in that cycle is
  still taken. An AW is also taken while W beats that came ahead of their AW
  are held, because the drain cannot end before those beats leave. From then
  on WREADY is high only for the W beats still owed by AWs already taken, and
  every B and R is delivered as usual. Other AWs and ARs wait, valid high,
  until ``quiesce_req`` falls, which happens when the stack is enabled again
  or a link reset drops the disable.
- When the AXI stack is disabled its readies are low, and its disable waits
  until the subordinate has no transaction outstanding and the manager has
  none at its fabric. The subordinate is idle when no tag is allocated and no
  SLVERR completion is pending. It reports quiesced when its stack has
  acknowledged the quiesce request, the AW and AR waiting when it closed have
  been taken, it is idle and it holds no message, W beat or response.
- No AXI channel accepts a transfer while the adapter is in reset, and a
  transfer presented in the first cycle after reset is taken then or later.

Configuration epochs
--------------------

The stack enables are the one configuration that both ends switch together.
Software writes the staged value to SHADOW_CTRL and sets COMMIT. The ends then
agree on the next configuration epoch (2 bits) over the sideband, and each
transmitter marks the switch with the epoch in the ``cfg_epoch`` trailer field
of its sequenced flits. A stack is the AXI bridge (VCs 0 to 2), the coherence
port (VCs 3 to 6) or the stream port (VC 7).

Each end holds two sets of enables. The transmit enables decide which ports
are open, and the receive enables decide which VCs the unpacker delivers.
Both are all ones after reset and after a link reset, with the epoch at 0.
The AXI subordinate opens only when the stack is enabled in both sets. Its
responses come back from the far manager, which may still send under the old
epoch, and the own receiver drops them until it has applied the new one.

Commit
~~~~~~

A commit goes through these steps when no stack is disabled by it:

#. The committing end (the proposer) reads SHADOW_CTRL, stages the value for
   the next epoch (current epoch plus 1, modulo 4) and sends CFG propose with
   that epoch and value.
#. The far end stages the value, sends CFG accept with the same epoch and
   value, and marks its transmitter to switch.
#. The proposer marks its transmitter to switch when CFG accept arrives.
#. A marked transmitter puts the new epoch on its next sequenced flit, payload
   or sequenced empty. It asks for a sequenced empty flit at once, so a quiet
   link switches at the next flit boundary, and a payload flit that is ready
   first carries the switch instead. The transmit enables take the staged
   value when that flit starts.
#. A receiver applies the staged value to its receive enables when it accepts
   the first sequenced flit of the new epoch, and records that flit's seq in
   CFG_STATUS ``switch_seq``.
#. An end is idle again once its receiver has applied the new epoch and its
   own first flit of the new epoch has been acknowledged by the far receiver.

Because the proposer stages at commit, the far end may switch before CFG
accept has reached the proposer. The proposer's receiver then applies the
epoch ahead of its own transmitter.

CFG propose and CFG accept carry the epoch and a 32-bit value whose bits 2:0
are the staged ``stack_enable`` (bit 0 AXI, bit 1 coherence, bit 2 stream)
and whose other bits are zero. CFG propose also carries the proposer's die ID
for the contest below. CFG accept repeats the epoch and value it staged.

CFG_STATUS ``pending`` is set from the commit until the end is idle again.
CFG_STATUS ``epoch`` and STATUS ``cfg_epoch`` give the epoch of the end's
transmitter.

One reconfiguration in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only one reconfiguration is in flight at a time. A commit while the end is
not idle is held and starts once the end is idle, with the SHADOW_CTRL value
read at that moment. A second commit while one is held changes nothing. So
live epochs never differ by more than one step and the 2-bit epoch never
wraps onto a live one.

A commit starts only while the link is up. A commit while the link is not up
is held until it is. A reconfiguration already started carries on through a
retrain or LINK_DOWN, including a wait before CFG propose (see Stack enable
and disable). Its sideband messages go out as usual, and the switch flits
and the credits that a wait needs come only once flits flow again.

An end accepts a CFG propose whenever it has nothing staged, whether or not
its own last switch flit has been acknowledged. A CFG propose for another
epoch than the next one, or a CFG accept that matches no proposal, is
ignored.

Both ends committing
~~~~~~~~~~~~~~~~~~~~

An end has a proposal from the start of its commit until CFG accept, whether
its CFG propose is sent, queued or still waiting for the end's own messages to
land. When an end with a proposal receives the far end's CFG propose, the
lower die ID wins:

- The winner ignores the far CFG propose (the sideband still acknowledges
  it) and waits for CFG accept. A winner that has not sent its CFG propose
  yet finishes its wait first.
- The loser withdraws its proposal and drops its staged value. A CFG propose
  already handed to the sideband is still sent, and the winner ignores it
  because it is still waiting for CFG accept. A loser that was still waiting
  sends none. The loser then handles the winner's CFG propose as above, so
  its ``quiesce_req`` follows the winner's value and a stack that the winner
  keeps enabled opens again. It holds its own commit, which starts again
  once it is idle.

Stack enable and disable
~~~~~~~~~~~~~~~~~~~~~~~~

Enabling a stack is the switch itself. Its credit counts resume from where
they stood, and its port opens only after its own transmitter has switched,
so every message of the stack travels under the new epoch.

Disabling a stack drains it in both directions first:

#. At commit the proposer asserts ``quiesce_req`` of every stack that the
   commit disables and stages the value. It sends CFG propose once every
   message that the ports of those stacks took has reached the far end's
   port. For each such stack the quiesce handshake must have completed at the
   port, and the transmit queues of the VCs that the port sends on must be
   empty with every credit of those VCs returned. These VCs are VC 0 and VC 1
   for the AXI stack, VCs 3 to 6 for the coherence stack and VC 7 for the
   stream.
#. The far end, on a CFG propose that disables a stack, stages the value,
   asserts ``quiesce_req`` of that stack and waits for its own local drain.
   Only then does it send CFG accept and mark its transmitter.
#. The proposer, on CFG accept, waits for its own local drain and only then
   marks its transmitter.
#. Both transmitters switch as above. ``quiesce_req`` stays asserted while the
   stack is disabled.

Because of this wait, every message of those stacks that the proposer took
has reached the far port before CFG propose arrives, and the far drain waits
for whatever it is still owed. The AXI subordinate completes its quiesce
handshake only with no transaction outstanding (see AXI4 bridge), so the
proposer's own AXI transactions have completed under the old epoch. VC 2
and the AXI manager are left out of the wait and drained only after CFG
accept. The proposer's manager answers every request that the far
subordinate sends, so under load from the far end they never settle until
the far stack has quiesced too. The far end can drain first because the
proposer quiesced at commit.

The local drain of a set of stacks is done when, for every stack of the set:

- the quiesce handshake has completed at the port (``quiesce_ack`` from the
  stack and nothing held in the port's transmit path),
- the transmit queues of its VCs are empty,
- every credit of its VCs has been returned, so the far receive buffers hold
  none of its messages and every flit that carried one has been accepted,
- for the AXI stack, the subordinate has no transaction outstanding and the
  manager has none at its fabric.

A port stops taking from its stack when it raises ``quiesce_req``. A message
that is waiting in that cycle is still taken, and the drain waits for it. The
AXI subordinate also takes the AW of W beats it already holds (see AXI4
bridge). The stack may acknowledge with a later message waiting and its valid
held high, and that message is taken once the stack is enabled again. Messages
that the port holds for its own stack's sink do not delay the drain, because
their credits have already been returned to the far end.

A stack whose far end holds its credits therefore drains later. A message that
still arrives for a stack disabled at the receiver is dropped and logged
(``disabled_drop``).

Drain timeout
~~~~~~~~~~~~~

Each end times each of its waits on its own. The proposer times its wait
before CFG propose from the start of the commit and its local drain from CFG
accept, and the far end times its local drain from CFG propose. After
``DRAIN_CFG.timeout`` clocks (65,536 after reset) without the wait's
conditions holding, the end raises ``drain_timeout`` in IRQ_STATUS, once per
wait. A proposer whose two waits both overrun therefore raises it twice. The
disable stays pending and the end keeps waiting with ``quiesce_req``
asserted. The conditions holding end the wait, also after ``drain_timeout``,
and the disable then goes on as usual (CFG propose or the switch at the
proposer, CFG accept at the far end). Only a link reset or a reset ends a
wait whose conditions never hold.

The clocks waited are compared with ``DRAIN_CFG.timeout`` in every cycle of
the wait, with greater-or-equal, and a compare that passes raises
``drain_timeout`` in the next cycle. The drain is complete in the first cycle
in which every condition of the wait holds, those of step 1 under Stack
enable and disable for the wait before CFG propose and those of the local
drain otherwise, and the wait ends in the cycle after. A compare in either of
these two cycles raises nothing, so a drain that completes in the cycle the
limit is reached, or in the cycle a lower limit arrives, raises no
``drain_timeout``. Otherwise a timeout written during the wait at or below
the clocks already waited raises ``drain_timeout`` in the cycle after the new
value reaches the controller, and a timeout of 0 raises it as soon as the
wait starts.

Link reset
~~~~~~~~~~

A link reset sets the epoch to 0 and both sets of enables to all ones at each
end. A reconfiguration in flight, a held commit, a wait before CFG propose, a
drain in progress and a CFG message not yet acknowledged are dropped, and
``quiesce_req`` from the controller is released. Software commits again if it
still wants the change. A CFG accept that still arrives from before the link
reset matches no proposal and is ignored.

Remote register access
~~~~~~~~~~~~~~~~~~~~~~

An APB access to 0x800 to 0xFFC reaches the far adapter's register at offset
``paddr - 0x800``. The local end sends register read (type 7) or register
write (type 8) and holds PREADY low until the far end's register response
(type 9) arrives. The far end performs the access between its own APB
accesses, with its APB write first when both fall in one cycle, and answers
with the read data (zero for a write) and an error flag. An APB read returns
the response data, and the error flag gives PSLVERR.

The register file hands a REMOTE access to the remote controller in the
cycle it takes it from APB, the first cycle of the access phase, and the
controller takes it in that same cycle. The access ends in the cycle after
the event that ends it (the response, the timeout, a sideband failure or a
link reset), and PREADY is asserted with PRDATA and PSLVERR in the cycle
after the access ends. A response that arrives in cycle t therefore gives
PREADY in cycle t + 2.

The three messages carry a 4-bit access number in payload bits 51:48. The
requester increments it for each access, and the far end copies it into its
response. A response whose number does not match the access waiting is
dropped.

- At most one remote access is in flight in each direction. An end serves
  one far request at a time, and a far request that arrives while an earlier
  one is still being answered is dropped without a response.
- Answering ends in the cycle the response is offered to the sideband, not
  when its ACK arrives. A far request that arrives after that is served while
  the earlier response waits for the sideband, is on the wire or is sent again
  after a lost ACK. Its response follows once the earlier one has been
  acknowledged. The requester acknowledges a repeated copy of the earlier
  response as a sideband duplicate and does not act on it.
- The far end answers with the error flag set and data 0 when the address is
  unmapped, and when it falls in its own REMOTE window (accesses are not
  chained).
- A response goes ahead of an own request that the sideband has not taken.
  A response that falls due while the request is offered takes its place in
  that cycle, and the request is offered again after the response's ACK. A
  request that the sideband has already taken is sent and acknowledged first.
  The response is then offered from cycle t + 595, with t as under
  Reliability for the request's ACK, and is taken in that cycle unless a
  link manager or configuration message was taken in the two cycles before.
- A REMOTE access handed over in cycle a is offered to the sideband from
  cycle a + 2 and, on an idle sideband, its start bit is low at ``sb_tx``
  from cycle a + 4, unless a far HELLO is arriving (see Reliability). A far request whose start bit is first low at ``sb_rx``
  in cycle s is taken by the register file in cycle s + 593 at the earliest,
  and its response falls due three cycles after it is taken.

A remote access ends with PSLVERR and no effect seen locally in these cases:

- No response has arrived 4 x SB_CFG ``timeout`` clocks (6,400 by default)
  after the access was taken from APB. This also raises ``remote_timeout`` in
  IRQ_STATUS. The event is signalled in the cycle the access ends, one cycle
  before PREADY. At the default sideband settings the sideband marks itself
  failed after about 19,800 clocks, so the access ends well before that.
  A response that arrives in the cycle the timeout falls due ends the access
  with its data.
- The sideband has failed. An access waiting then ends in the next cycle,
  and every later one ends in the cycle after it is taken, without a
  message. PREADY of such a later access is therefore asserted in the third
  cycle of its access phase, as for a local access.
- A link reset cancels the access, whether its message is still in flight or
  already acknowledged. It ends in the cycle after the cancel.

A write that timed out may still have been performed at the far end. A
response that arrives after its access ended is dropped by the access number.

Sideband
--------

The sideband is one wire in each direction, idle high, with one bit every 8
clocks. The receiver synchronizes the wire, detects the falling edge of the
start bit and samples each bit in its middle, so the two ends need not share a
clock phase.

A frame is a start bit (0), the 64-bit message with bit 0 first, the CRC-8 of
the message with bit 0 first, and a stop bit (0): 74 bit times, 592 clocks. At
least one idle bit time separates frames. The CRC-8 is the marker's
(polynomial 0x07, initial 0), taken over message bits 63 down to 0. A frame
with a bad CRC or a bad stop bit is dropped. A sender reset in mid-frame
leaves the wire high, and because the stop bit is 0 such a tail of ones never
forms a good frame.

.. list-table:: Message, bit 0 first
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - type
   * - 7:4
     - tag
   * - 63:8
     - payload, by type (payload bit 0 is message bit 8)

.. list-table:: Message types
   :header-rows: 1

   * - Type
     - Name
     - Payload, bit 0 first
   * - 1
     - HELLO
     - ``just_reset`` 0, ``out_of_step`` 1, zero 7:2, ``die_id`` 11:8,
       ``version`` 15:12, zero above
   * - 2
     - PARAM
     - ``num_lanes`` 7:0, ``num_spares`` 15:8, ``seq_bits`` 23:16,
       ``replay_depth_log2`` 31:24, ``rx_buf_log2`` 39:32, zero above
   * - 3
     - RETRAIN
     - ``cause`` 3:0 (0 CRC, 1 replay, 2 alignment, 3 lane errors, 4 software),
       ``tx_epoch`` 7:4, ``far_rx`` 8 (retrain the receiving end's receive
       direction), ``far_tx`` 9 (its transmit direction)
   * - 4
     - MAP
     - ``mask`` 39:0 (physical lanes), ``width`` 41:40 (0 x8, 1 x16, 2 x32), ``epoch`` 45:42
   * - 5
     - CFG propose
     - ``epoch`` 1:0, ``value`` 33:2, ``die_id`` 37:34
   * - 6
     - CFG accept
     - ``epoch`` 1:0, ``value`` 33:2 as staged
   * - 7
     - register read
     - ``addr`` 15:0, ``access`` 51:48
   * - 8
     - register write
     - ``addr`` 15:0, ``data`` 47:16, ``access`` 51:48
   * - 9
     - register response
     - ``data`` 31:0, ``error`` 32, ``access`` 51:48
   * - 10
     - ACK
     - ``acked_tag`` 3:0, ``acked_hello`` 4

Framing and timing
~~~~~~~~~~~~~~~~~~

- One idle bit time follows every frame, so frame starts are at least 600
  clocks apart. We call these 600 clocks a slot. The idle bit also gives the
  receiver the falling edge of the next start bit.
- The receiver samples 4 clocks after it sees the falling edge through its
  two-flop synchronizer, then every 8 clocks. A start bit sampled as 1 is a
  false start and is ignored.
- A frame arrives in cycle s + 592, where s is the first cycle in which its
  start bit is low at ``sb_rx``.
- After reset the receiver is out of step, since the reset may have fallen
  inside a far frame. It takes no start bit until ``sb_rx`` has been high in
  592 consecutive cycles, and then takes the next falling edge. No run of ones
  inside a frame is that long. A frame that starts earlier is lost, as is a
  frame sent to an end in reset, and the usual retransmission recovers it.
- The first frame after reset has its start bit on ``sb_tx`` in cycle 602,
  whatever ``sb_rx`` carries. Cycle 1 is the first cycle after the adapter
  leaves reset, in which an APB access is taken at once (see Transfers), so
  the wire stays idle for 601 cycles. Requests are accepted from the first
  cycle after reset.
- The sideband sets ``out_of_step`` in every HELLO frame whose start bit goes
  out before cycle c + 595, where cycles c to c + 591 are the first run of 592
  cycles with ``sb_rx`` high after reset, and clears it otherwise, whatever
  the client handed over. An end that receives a HELLO with ``out_of_step`` set starts
  its next frame, normally the ACK of that HELLO, only once its ``sb_tx`` has
  been high for 601 consecutive cycles, as after reset. The far receiver is
  then in step when that frame arrives. A frame already on the wire is
  finished first.

Reliability
~~~~~~~~~~~

- Every message but ACK carries a 4-bit tag. The sender increments its tag for
  each new message and keeps one message in flight.
- Every good frame of types 1 to 9 is answered with ACK. The ACK frame has
  type 10, tag field 0 and the acknowledged tag in its payload. Frames of type
  0 or 11 to 15 are dropped without ACK.
- A message whose tag equals the last tag accepted from that sender is a
  duplicate: it is acknowledged again and not acted on.
- HELLO is never a duplicate. It always acts and resets the receiver's tag
  state, because the sender's tags restart after its reset.
- The ACK of a HELLO has ``acked_hello`` set, and every other ACK has it
  clear. An ACK ends the message in flight only if its tag matches, its
  ``acked_hello`` matches whether that message is a HELLO, and the message has
  been sent at least once. Other ACKs are ignored. Tags restart at 0 after a
  reset, so an ACK from before the reset must never complete the new HELLO.
- After its own reset, an end drops every good frame except HELLO and the ACK
  of its own HELLO until that ACK arrives, and acknowledges none of them. A
  HELLO received meanwhile acts and is acknowledged as usual. The first
  message a client hands over after reset must be HELLO. A frame sent before
  the reset and still on the wire is therefore never acted on.
- An owed ACK takes the next slot boundary, ahead of any message, so it never
  waits behind the sender's own unacknowledged message and both ends sending
  in the same cycle cannot deadlock. One ACK is held at a time, the newest
  wins. After a HELLO with ``out_of_step`` set, the ACK waits for the end of
  the quiet run instead of the slot boundary.
- Own messages wait while a far frame that reads as a HELLO arrives, so that
  the ACK of a HELLO with ``just_reset`` never waits behind an own frame.
  Past PARAM, the link reset that such a HELLO causes then cancels the
  waiting message unless it is HELLO or PARAM. Let s be the first cycle in
  which a far start bit is low at ``sb_rx``. Once the receiver has sampled
  the type bits as HELLO, no own message frame has its start bit on
  ``sb_tx`` from cycle s + 40 to cycle s + 592, or only to cycle s + 79 when
  ``just_reset`` reads 0. This holds also for a frame whose CRC turns out
  bad. A frame that started earlier runs on. When the HELLO arrives good, its
  ACK is owed from cycle s + 592 and goes ahead of the waiting message.
- The retransmit timer starts when the idle bit time after each own frame
  ends. When it reaches the sideband timeout (1,600 clocks by default) the
  message is sent again at the next free slot boundary, after any owed ACK.
  The timeout must be at least 1,200 clocks plus twice the wire delay. A
  HELLO frame sent with ``out_of_step`` set waits 601 clocks longer, to cover
  the far end's quiet run.
- The expiry that follows the last allowed retransmission (8 by default, so 9
  transmissions in all) marks the sideband failed. The limit is read at each
  expiry, so an expiry that finds at least ``retry_max`` retransmissions
  already made fails the sideband, also when the limit was lowered below them
  while the message was in flight. The mark holds until reset.
  Frames are still received and acknowledged, but no new message is sent, and
  both directions go to LINK_DOWN. If the sideband fails before its HELLO is
  acknowledged, frames other than HELLO are still dropped without ACK.
- A link reset cancels the end's own message in flight unless it is HELLO or
  PARAM. The message is not sent again and counts as done for its client. A
  frame of it whose stop bit has not started is ended with a stop bit of 1, so
  the far end drops it. A frame that still completes arrives ahead of the ACK
  of the HELLO that caused the link reset, so the far end's gate drops it.
  No request is accepted in the cycle of a link reset.
- Queued messages go out link manager first, then configuration, then
  register access. A message once taken is never pre-empted.
- The sideband takes an offered message in the cycle it is offered while it
  holds no own message. The own message ends when its ACK arrives, in cycle
  t + 592 where t is the first cycle in which the ACK's start bit is low at
  ``sb_rx``, and the next message can be taken from cycle t + 593.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - flit CRC error, seq ahead of expected
     - drop, one NAK per episode, count
   * - seq behind expected
     - drop silently, count duplicates
   * - ACK or NAK outside the window
     - ignore, count
   * - 8 consecutive CRC failures, replay escalation, Misaligned, lane error
       counter over threshold, far-end request, software
     - retrain of that direction
   * - deskew overflow
     - flush every FIFO, realign
   * - fewer than 8 usable lanes, sideband failure, parameter mismatch
     - LINK_DOWN and interrupt; AXI subordinate completes outstanding and new
       transactions with SLVERR; coherence and stream ready low
   * - far-end reset
     - link reset
   * - sideband CRC error
     - frame dropped, the sender retransmits
   * - message for a disabled stack, credit overrun
     - drop, error log entry, interrupt

A LINK_DOWN of cause 2 is left by a software retrain (CMD ``retrain``) of
the receive direction or by reset. Causes 1 and 3 are left only by reset (see
Leaving LINK_DOWN). After LINK_DOWN and a software retrain, new AXI requests
are held until every request sent before has had its response returned and
discarded, and a cut write burst is closed with WSTRB 0 beats, so an old
response never completes a new transaction. The flit state of the other stacks
is kept.

Registers
---------

The register file (``agd_regs``) sits on APB4. Registers are 32 bits wide at
word addresses, and ``paddr`` bits 1:0 are ignored. The local map covers
0x000 to 0x7FC, and the window at 0x800 to 0xFFC reaches the registers of the
far adapter through the sideband. Every other address, up to 0xFFFF, is
unmapped.

Register map
~~~~~~~~~~~~

The reset value is given for the default configuration and, where it
differs, for the small one. A read-only register that shows another unit's
status returns the value that unit drives in the cycle in which the read is
taken (see Transfers), and its reset value is the value that unit holds in
reset.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Reset, small
   * - 0x000
     - ID
     - RO
     - 0x4144_0001
     -
   * - 0x004
     - CTRL
     - RW
     - 0x0000_0027
     - 0x0000_0007
   * - 0x008
     - CMD
     - WO
     - 0
     -
   * - 0x00C
     - STATUS
     - RO
     - 0
     -
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     -
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     -
   * - 0x018
     - REPLAY_CFG
     - RW
     - 0x0084_0400
     -
   * - 0x01C
     - TRAIN_CFG
     - RW
     - 0x0040_0200
     -
   * - 0x020
     - WRR
     - RW
     - 0x5555_5555
     -
   * - 0x024
     - FAST_CAP
     - RW
     - 0x0000_0004
     -
   * - 0x028
     - SB_CFG
     - RW
     - 0x0008_0640
     -
   * - 0x02C, 0x030
     - LANE_DISABLE_LO, LANE_DISABLE_HI
     - RW
     - 0
     -
   * - 0x034, 0x038
     - LANE_FAILED_LO, LANE_FAILED_HI
     - RO
     - 0
     -
   * - 0x040, 0x044
     - TX_MAP_LO, TX_MAP_HI
     - RO
     - 0
     -
   * - 0x048, 0x04C
     - RX_MAP_LO, RX_MAP_HI
     - RO
     - 0
     -
   * - 0x060
     - CRC_ERRORS
     - RC
     - 0
     -
   * - 0x064
     - NAKS
     - RC
     - 0
     -
   * - 0x068
     - REPLAYS
     - RC
     - 0
     -
   * - 0x06C
     - DUPLICATES
     - RC
     - 0
     -
   * - 0x070
     - RETRAINS
     - RC
     - 0
     -
   * - 0x074
     - LOST_FLITS
     - RC
     - 0
     -
   * - 0x078
     - ACK_OUT_OF_WINDOW
     - RC
     - 0
     -
   * - 0x07C
     - OVERRUNS
     - RC
     - 0
     -
   * - 0x080 + 4v
     - CREDIT[v], v = 0 to 7
     - RO
     - 0x0000_0100
     - 0x0000_0040
   * - 0x100 + 4p
     - LANE_ERR[p], p = 0 to 33 (small: 0 to 8)
     - RC
     - 0
     -
   * - 0x200 + 8i
     - ERRLOG[i] word 0, i = 0 to 15
     - RO
     - 0
     -
   * - 0x204 + 8i
     - ERRLOG[i] word 1
     - RO
     - 0
     -
   * - 0x280
     - ERRLOG_PTR
     - RO
     - 0
     -
   * - 0x300
     - SHADOW_CTRL
     - RW
     - 0x0000_0007
     -
   * - 0x304
     - COMMIT
     - WO
     - 0
     -
   * - 0x308
     - CFG_STATUS
     - RO
     - 0
     -
   * - 0x30C
     - DRAIN_CFG
     - RW
     - 0x0001_0000
     -
   * - 0x800 to 0xFFC
     - REMOTE
     - RW
     - none
     -

The access types are:

- RW: read and written. Bits outside the fields read 0 and ignore writes.
- RO: read only. A write completes with PSLVERR and changes nothing.
- WO: write only. A read returns 0 without error.
- W1C: a written 1 clears the bit, a written 0 leaves it.
- RC: a read returns the value and clears it. A write completes with PSLVERR
  and clears nothing.

Fields
~~~~~~

Every field below has the access of its register unless the table says
otherwise. Bits not listed read 0.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ID
     - 31:0
     - ``id``
     - 0x4144_0001
     - block and version
   * - CTRL
     - 2:0
     - ``stack_enable`` (RO)
     - 0x7
     - stack enables applied by the own transmitter (bit 0 AXI, 1 coherence,
       2 stream)
   * - CTRL
     - 5:4
     - ``max_width``
     - 2 (small: 0)
     - widest map allowed: 0 x8, 1 x16, 2 x32. A write of 3 leaves the field
       unchanged.
   * - CTRL
     - 8
     - ``loopback``
     - 0
     - drives ``phy_loopback``
   * - CMD
     - 0
     - ``retrain``
     - 0
     - 1 starts a software retrain (see Map change, repair and retrain)
   * - CMD
     - 1
     - ``poison``
     - 0
     - 1 poisons one transmission (see Poison)
   * - CMD
     - 2
     - ``clear_failed``
     - 0
     - 1 drops every failed-lane mark
   * - STATUS
     - 2:0, 6:4
     - ``tx_state``, ``rx_state``
     - 0
     - link state of each direction (0 RESET, 1 PARAM, 2 TRAIN, 3 ALIGN,
       4 ACTIVE, 5 RETRAIN, 6 LINK_DOWN)
   * - STATUS
     - 8
     - ``link_up``
     - 0
     - the ports may open
   * - STATUS
     - 15:12
     - ``down_cause``
     - 0
     - LINK_DOWN cause, 0 when none
   * - STATUS
     - 17:16, 19:18
     - ``tx_width``, ``rx_width``
     - 0
     - width of each direction's map (0 x8, 1 x16, 2 x32)
   * - STATUS
     - 23:20, 27:24
     - ``tx_epoch``, ``rx_epoch``
     - 0
     - map epoch of each direction
   * - STATUS
     - 29:28
     - ``cfg_epoch``
     - 0
     - configuration epoch
   * - IRQ_STATUS, IRQ_ENABLE
     - 7:0
     - one bit per event
     - 0
     - see Interrupts
   * - REPLAY_CFG
     - 15:0
     - ``timeout``
     - 1,024
     - replay timer, clocks without ACK progress (must exceed the time from a
       flit's transmission to the arrival of the trailer that acknowledges it)
   * - REPLAY_CFG
     - 19:16
     - ``escalate``
     - 4
     - replays without progress before a retrain
   * - REPLAY_CFG
     - 23:20
     - ``crc_fail_retrain``
     - 8
     - consecutive CRC failures before a retrain
   * - TRAIN_CFG
     - 15:0
     - ``prbs_clocks``
     - 512
     - PRBS test time, clocks
   * - TRAIN_CFG
     - 31:16
     - ``lane_threshold``
     - 64
     - lane error threshold, for the PRBS test and for the lane error count in
       ACTIVE (see Map change, repair and retrain)
   * - WRR
     - 4v+3:4v
     - ``weight`` of VC ``v``
     - 5
     - slots per arbitration round
   * - FAST_CAP
     - 3:0
     - ``fast_cap``
     - 4
     - fast-path slots per flit, 0 counts as 1
   * - SB_CFG
     - 15:0
     - ``timeout``
     - 1,600
     - sideband retransmit timeout, clocks (at least 1,200 plus twice the
       wire delay)
   * - SB_CFG
     - 19:16
     - ``retry_max``
     - 8
     - retransmissions before the sideband fails
   * - LANE_DISABLE_LO, _HI
     - 31:0, 7:0
     - physical lanes 31:0, 39:32
     - 0
     - lanes kept out of every map. Only lanes below 34 (small: 9) exist,
       and the bits of the others read 0.
   * - LANE_FAILED_LO, _HI
     - 31:0, 7:0
     - physical lanes 31:0, 39:32
     - 0
     - lanes marked failed, cleared by ``CMD.clear_failed``
   * - TX_MAP_LO, RX_MAP_LO
     - 31:0
     - ``mask`` 31:0
     - 0
     - physical lanes of the map
   * - TX_MAP_HI, RX_MAP_HI
     - 7:0, 17:16, 23:20
     - ``mask`` 39:32, ``width``, ``epoch``
     - 0
     - rest of the map
   * - counters at 0x060 to 0x07C
     - 31:0
     - ``count``
     - 0
     - see Counters
   * - CREDIT[v]
     - 11:0
     - ``advertised``
     - 256 (small: 64)
     - this end's freed count of VC ``v``
   * - CREDIT[v]
     - 27:16
     - ``limit``
     - 0
     - the far end's count as last taken
   * - LANE_ERR[p]
     - 15:0
     - ``count``
     - 0
     - PRBS, marker and valid-drop errors of physical lane ``p``
   * - ERRLOG[i] word 0
     - 7:0, 10:8, 21:16, 31:24
     - ``code``, ``vc``, ``lane``, ``detail``
     - 0
     - see Error log
   * - ERRLOG[i] word 1
     - 31:0
     - ``timestamp``
     - 0
     - cycle counter when the entry was written
   * - ERRLOG_PTR
     - 3:0
     - ``next``
     - 0
     - entry written next
   * - ERRLOG_PTR
     - 8
     - ``wrapped``
     - 0
     - set when entry 15 is written, held until reset
   * - SHADOW_CTRL
     - 2:0
     - ``stack_enable``
     - 0x7
     - stack enables for the next commit
   * - COMMIT
     - 0
     - ``commit``
     - 0
     - 1 starts a reconfiguration with SHADOW_CTRL
   * - CFG_STATUS
     - 0
     - ``pending``
     - 0
     - a reconfiguration is in flight
   * - CFG_STATUS
     - 5:4
     - ``epoch``
     - 0
     - configuration epoch
   * - CFG_STATUS
     - 25:16
     - ``switch_seq``
     - 0
     - seq of the flit that carried the last switch
   * - DRAIN_CFG
     - 23:0
     - ``timeout``
     - 65,536
     - clocks a stack disable may drain before the drain timeout

Transfers
~~~~~~~~~

An APB access is taken in the first cycle of its access phase. Every local
access takes two wait states, so PREADY is asserted in the third cycle of the
access phase, with PRDATA and PSLVERR. PRDATA is 0 on a write
and on an error, and PSLVERR and PRDATA are 0 while PREADY is low. PREADY is
low while the adapter is in reset, which lasts two cycles beyond the rise of
``rst_n`` (see Ports). An access phase that starts in the first cycle after
the adapter leaves reset is taken at once and completes two cycles later. An
access phase that starts earlier waits with PREADY low until then.

A write updates only the bytes whose PSTRB bit is set. This applies to RW
fields, W1C bits and the command bits of CMD and COMMIT, so a write with
PSTRB 0 completes without effect. PSTRB is ignored on reads.

PSLVERR is returned, and nothing changes, for:

- a read or write of an unmapped address, including LANE_ERR[p] beyond the
  physical lanes and the gaps 0x03C, 0x050 to 0x05C, 0x0A0 to 0x0FC, 0x284 to
  0x2FC and 0x310 to 0x7FC
- a write to an RO or RC register
- a REMOTE write whose PSTRB is not 0xF, which is not sent
- a REMOTE access that times out or that the far end answers with an error

Accesses take effect in the order they are taken. A written value reaches the
other units from the cycle in which PREADY is asserted, and a command pulse
(CMD, COMMIT) is high in exactly that cycle.

Counters
~~~~~~~~

The eight counters at 0x060 to 0x07C are 32 bits wide and the LANE_ERR
counters 16 bits. Each saturates at its maximum and clears on read. An event
shows in the counter two cycles after it is signalled. A read returns every
event signalled before the cycle in which the read is taken and clears the
counter. Events signalled in that cycle or later count after the clear, so
none is lost.

.. list-table::
   :header-rows: 1

   * - Counter
     - Adds per event
   * - CRC_ERRORS
     - 1 per flit that fails its CRC, poisoned flits included; a cut flit adds nothing
   * - NAKS
     - 1 per NAK episode
   * - REPLAYS
     - 1 per replay started
   * - DUPLICATES
     - 1 per duplicate flit dropped
   * - RETRAINS
     - 1 per direction that starts a retrain, so 2 when both directions of the end start in the same cycle
   * - LOST_FLITS
     - the number of unacknowledged flits dropped at a link reset
   * - ACK_OUT_OF_WINDOW
     - 1 per ACK or NAK outside the window
   * - OVERRUNS
     - 1 per VC with a credit overrun in the cycle
   * - LANE_ERR[p]
     - 1 per PRBS, marker or valid-drop error on physical lane ``p``

Interrupts
~~~~~~~~~~

A read of IRQ_STATUS returns the bits of the events signalled before the
cycle in which it is taken, whether or not they are enabled. A written 1
clears the bit for the events signalled
before the cycle in which the write is taken, and an event signalled in that
cycle or later leaves the bit set. ``irq`` is high while any bit is set in
both IRQ_STATUS and IRQ_ENABLE, from the second cycle after the event.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``link_down``
     - a direction entering LINK_DOWN, the second direction of an end included
   * - 1
     - ``retrain``
     - a retrain of either direction
   * - 2
     - ``overrun``
     - a credit overrun on any VC
   * - 3
     - ``disabled_drop``
     - a message dropped for a disabled stack
   * - 4
     - ``lost_flits``
     - unacknowledged flits dropped at a link reset
   * - 5
     - ``drain_timeout``
     - a stack disable whose drain timed out
   * - 6
     - ``lane_failed``
     - a lane newly marked failed
   * - 7
     - ``remote_timeout``
     - a REMOTE access that timed out

Error log
~~~~~~~~~

The error log is a ring of 16 entries of two words. ERRLOG_PTR.next names the
entry written next, and after ``wrapped`` is set it also names the oldest
entry. Word 1 holds the 32-bit cycle counter, which is 0 in the first cycle
after reset, counts every cycle and wraps. An entry with code 0 has never
been written.

.. list-table::
   :header-rows: 1

   * - Code
     - Event
     - Other fields
   * - 1
     - credit overrun
     - ``vc``
   * - 2
     - message dropped for a disabled stack
     - ``vc``
   * - 3
     - LINK_DOWN
     - ``detail`` = the cause the direction entered LINK_DOWN with
   * - 4
     - retrain
     - ``detail`` = retrain cause
   * - 5
     - flits lost at a link reset
     - ``detail`` = number of flits, saturating at 255
   * - 6
     - drain timeout
     -
   * - 7
     - lane marked failed
     - ``lane``
   * - 8
     - REMOTE access timeout
     -

Fields an entry does not use are 0. The log writes at most one entry per
cycle, normally two cycles after the event. Each event source has one waiting
flag: every VC for codes 1 and 2, each direction for code 3, every lane for
code 7, and one for each other code. An event whose flag is still set is
merged into the waiting entry (code 5 adds its flits, and codes 3 and 4 keep
the cause of the first event). An event that reaches the log in the cycle its
source's waiting entry is written is merged into that entry.

Each direction entering LINK_DOWN is one event, logged with the cause it
entered with. STATUS.down_cause keeps the first cause, so the detail of a
later entry can differ from it. When both directions enter LINK_DOWN in the
same cycle, they share the cause and two entries are written. Retrains are
logged per end instead, so both directions starting a retrain in the same cycle
write one entry, with the cause of the receive direction. Waiting events are
written lowest code first, and within a code lowest VC or lane first, the
receive direction before the transmit direction. A read of an entry taken in
the cycle it is written returns the new contents.

Stack enable and commit
~~~~~~~~~~~~~~~~~~~~~~~

Stack enables are changed only through a reconfiguration. Software writes
SHADOW_CTRL and then COMMIT with bit 0 set, which passes one commit pulse to
the reconfiguration controller. CTRL.stack_enable follows once the own
transmitter has switched, and CFG_STATUS.pending is clear once both ends have
switched. SHADOW_CTRL must not change while ``pending`` is set. A link reset
returns the applied enables to all ones and leaves SHADOW_CTRL as written.

Remote window
~~~~~~~~~~~~~

An access at ``0x800 + a`` is the far adapter's access at ``a``. The register
file hands it to the remote access controller and holds PREADY low until the
answer comes back. PREADY is then asserted in the cycle after the answer,
with the far PRDATA, or with PSLVERR when the access timed out or the far end
answered with an error. The remote access controller answers every request,
with an error at the latest when its own timeout expires, and the register
file has no timeout of its own.

The far end's accesses arrive from its remote access controller and are served
between local accesses with the same rules, clear on read included. A far
access is taken in the cycle of its request handshake, and ``far_rsp_valid``
is asserted two cycles later, which is also the cycle its write reaches the
other units. The far port is not ready while the adapter is
in reset, in the first cycle after reset, or in a cycle in which a local access
phase is taken. An APB write and a far write in the same cycle are therefore
ordered APB first. Far accesses continue to be served while an APB access
waits on the REMOTE window. A far access that addresses the REMOTE window
(0x800 to 0xFFC) is answered with an error, so accesses never chain.

Who meets whom
--------------

Where two requests can meet on one resource, the outcome is:

- Both ends commit a configuration at once: the lower die ID wins.
- Both ends request a repair in the same cycle: each direction retrains on its
  own, with its own map and epoch.
- Both directions retrain at once: independent, the marker carries both
  epochs.
- A software map change and another retrain trigger of the same direction:
  the direction retrains once, and the map follows the new settings.
- Both ends send a sideband frame in the same cycle: both frames go through,
  and each ACK goes out at the next frame boundary. The ACK of a HELLO with
  ``out_of_step`` set waits for the quiet run instead.
- Both ends send HELLO at once after both left reset in the same cycle: each
  acts on the other's HELLO once; bring-up follows.
- One end leaves reset so much later that the other end's first HELLO starts
  on its ``sb_rx`` before its receiver is in step: that HELLO is lost and is
  sent again after the sideband timeout, and bring-up follows later.
- An own sideband message falls due while a far HELLO arrives: it waits (see
  Reliability), and the ACK of a HELLO with ``just_reset`` goes first.
- Two stacks' messages in one beat: the packer's arbitration decides, within
  the slot rules; the order between VCs is free.
- An ACK and a NAK for the same flit: the later trailer wins.
- A register write from APB and a remote write from the far end in the same
  cycle: the APB write goes first, the order is otherwise free.
- A clearing read of a counter taken in the cycle an event of that counter is
  signalled: the read returns the count without the event, and the event is
  the first count after the clear.
- A written 1 to an IRQ_STATUS bit taken in the cycle an event of that bit is
  signalled: the bit stays set.
- A B and an R waiting in the AXI manager for the VC 2 transmit queue: the B
  goes first.
- An AW and an AR arriving on VC 0 at the AXI manager: each kind keeps its
  own arrival order, and the order between them at the fabric is free.
- A new AXI request and the drain after a link reset: the request waits in
  the receive buffer until the manager is drained.
- An AR taken and an RLAST of the same ID in one cycle at the AXI manager:
  both take effect, and the RLAST belongs to the older read.
- An AW and an AR at the subordinate in the same cycle while the link is up:
  they take turns on the VC 0 queue, one request per cycle.
- A B waiting in the B store and the SLVERR completion of a later write of the
  same ID after LINK_DOWN: the stored B goes first.
- The real response of a transaction outstanding at LINK_DOWN, arriving after
  it, and the SLVERR completion of that transaction: the port sees the
  completion, whichever comes first, and the response is discarded.
- Both ends start a remote access at once with both sidebands idle: the
  requests cross on the wires, and each end sends its response after its own
  request has been acknowledged (see Remote register access).
- A commit and a far CFG propose in the same cycle: the far CFG propose is
  handled first and the commit is held.
