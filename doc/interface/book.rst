Speculative top of book
~~~~~~~~~~~~~~~~~~~~~~~

The book keeps the best bid, best ask and their sizes for each of the 1,024 instruments, and it
owns the instrument table (channel, session, the four pair slots, the price band and the limits).
Every message token from the extractor is merged into its instrument's row, and the result goes to
all four pair lanes two cycles later. Each book row holds two copies of the top of book. One is the
committed copy and the other is written by the epoch that is still open, so a bad frame is undone
by dropping a flag rather than by rewriting rows. The book is also the one place the host writes an
instrument's pair slots. When a commit moves a slot, the book brings the lanes and the risk gate
over to the new mapping in hardware (see Slot commits and leg remaps).

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronized active-low reset.
   * - ``host_req``, ``host_rsp``
     - in, out
     - Host window WIN_BOOK (see Host window).
   * - ``evt``, ``evt_valid``, ``evt_ready``, ``evt_drop``
     - out, out, in, out
     - Events (see Events).
   * - ``ext_book_token``
     - in
     - One token a cycle at most, in cycle 5. There is no ready.
   * - ``arb_all_verdict``
     - in
     - Verdict of an epoch, applied in the cycle it is shown.
   * - ``book_lane_msg[4]``
     - out
     - Message or refresh record to each lane, in cycle 7 of its token or refresh.
   * - ``book_lane_limit[4]``
     - out
     - Limits of an instrument for one row and leg of a lane.
   * - ``book_lane_remap[4]``
     - out
     - Mark of one row and leg of a lane whose instrument changes.
   * - ``book_risk_slot_upd``
     - out
     - An instrument and its four new slots, valid for one cycle.
   * - ``risk_book_slot_done``
     - in
     - One-cycle answer of the risk gate to ``book_risk_slot_upd``.
   * - ``book_time_stat``
     - out
     - One pulse per parity error, crossed book and band drop (see Events).

The module is ``tbt_book #(NUM_INSTRUMENTS, NUM_LANES)``.

Operation
^^^^^^^^^

A token shown on ``ext_book_token`` in cycle 5 reads its instrument entry and its book row. In
cycle 6 the token is merged into the newest view of the row, and in cycle 7 ``book_lane_msg`` shows
the result to every lane. The row's pointer and flag are updated at the end of cycle 7, and the
merged row is written to the RAM in cycle 8. The merge takes these fields of the token:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Token kind
     - Fields taken
   * - one-sided, bid
     - ``bid_price``, and each size whose valid bit is set
   * - one-sided, ask
     - ``ask_price``, and each size whose valid bit is set
   * - two-sided
     - ``bid_price``, ``ask_price``, and each size whose valid bit is set
   * - size only
     - each size whose valid bit is set

A row that was never written, or was cleared by the host, reads as all zeros. A side with a zero
price is absent. The view a token merges into is the speculative copy when the row's flag is set
and the committed copy otherwise. Every write still in flight is forwarded, newest first, so a
token one cycle behind another on the same instrument sees its update (a late size token
included).

Where the merged row is written depends on the token's epoch:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Epoch of the token
     - Effect
   * - open (no verdict yet)
     - The speculative copy is written and the row's flag is set.
   * - closed good
     - The committed copy is written, and the flag is left clear.
   * - closed bad
     - The token is squashed. It writes nothing and sends no message.

The epoch's state is taken from the last two verdicts on ``arb_all_verdict``. A token whose epoch
is neither of them is treated as open. A verdict applies in the cycle it is shown. A good verdict
makes every flagged row's speculative copy committed and clears the flag. A bad verdict clears
every flag, so the rows fall back to their committed copies. A token reading its row in cycle F+2
or later (F+1 being the verdict cycle) sees the committed state.

A verdict that arrives in cycle 6 of a token of the same epoch is applied to that token as if it
had come earlier: a bad one squashes it and a good one makes its write go to the committed copy. A
verdict that arrives in cycle 7 comes too late for the lane message, which is already shown (the
lanes squash it themselves), but it still decides the write. A bad one drops the write, and a good
one commits it.

Lane messages
^^^^^^^^^^^^^

All four ``book_lane_msg`` entries of a token are valid together and carry the same message, except
for the slot, which is the instrument's slot for that lane. A lane whose slot is not valid ignores
the message. A refresh record (``refresh`` set) is valid only on the lanes it is meant for and never
shares a cycle with a message.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``size_only``
     - The token was a size-only token.
   * - ``epoch``, ``replay``, ``stamp``, ``instrument``
     - Copied from the token.
   * - ``channel``, ``session``
     - From the instrument entry.
   * - ``slot``
     - The instrument's pair slot for this lane.
   * - ``inhibit``
     - The new top is crossed, or the row has a parity error (now or since its last clear).
   * - ``top``
     - The new top of book after the merge.
   * - ``committed``
     - The committed top after the merge. It equals ``top`` when the epoch has closed good, and
       otherwise it is the committed copy read in cycle 6.
   * - ``refresh``, ``speculative``
     - Zero in a message.

No message is sent for a token whose epoch is bad, whose instrument is past the last one, whose
instrument entry was never committed or fails parity over its slots, or whose price is outside the
band. A token whose entry fails parity only over band and limits sends its message unmerged, with
``inhibit`` set (see Checks).

Checks
^^^^^^

Every price that a token carries (the bid of a one-sided bid token, both of a two-sided token) must
lie within the instrument's band, ``BAND_LOW`` to ``BAND_HIGH`` inclusive. Otherwise the whole token
is dropped and EVT_BAND is raised. Size-only tokens are not checked.

The book is crossed when both prices are present and the bid is greater than or equal to the ask.
A crossed update is applied and sent with ``inhibit`` set. EVT_CROSSED is raised only by an update
that turns an uncrossed view into a crossed one.

A book row carries one parity bit. An instrument entry carries two, one over the channel, session
and slots and one over the band and limits, so that a fault in the larger part still leaves the
slots trusted. Parity is generated on write and checked on every read that comes from the RAM. A
read served by forwarding is not checked. The cases differ in what reaches the lanes:

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Table
     - Effect
     - Until
   * - book row
     - The row reads as empty. A token is merged into zeros, its write stores good parity again,
       and its message carries ``inhibit``, as does every later message and refresh record on the
       instrument. The lane holds the leg's inhibit bit from the last message, so the instrument's
       pairs are inhibited and no other pair is. EVT_PARITY is raised with flag bit 0.
     - BOOK_CLEAR of the row. The next message on the instrument then clears the lanes' inhibit
       bit, unless the book is crossed.
   * - instrument entry, band or limits
     - A token on the instrument is not merged and writes nothing, and EVT_PARITY is raised with
       flag bit 1. Its message is still sent, with the row's view unchanged and ``inhibit`` set, so
       the instrument's pairs are inhibited and no other pair is.
     - The next commit of the entry. It takes the unselected fields as zero, so it normally selects
       every field. The next message after it clears the lanes' inhibit bit.
   * - instrument entry, channel, session or slots
     - Every token on the instrument is dropped with EVT_PARITY (flag bit 2) and sends no message.
       The slots cannot be trusted, so the lanes are not told, and they keep the instrument's last
       prices.
     - The next commit of the entry, as above.

A refresh read that finds a book row parity error sets the row's inhibit and raises EVT_PARITY like
a token, but it writes nothing, so every later read finds the error again until a token rewrites the
row.

Error injection
^^^^^^^^^^^^^^^

PARITY_INJECT has one bit for the book rows and one for each parity bit of the instrument table.
While a bit is set, the next write to that table stores that parity inverted, and the bit then
clears itself in the cycle of that write. For the book rows that is the next row write of any token
(cycle 8), and for the instrument table the next commit. BOOK_CLEAR writes no RAM word and does not
take the bit. A host write to PARITY_INJECT replaces every bit.

A top-level test uses the register to make a parity error on a chosen entry. To hit book row ``i``,
it sets bit 0 and then sends a token on ``i`` before any other token writes a row. Reads up to three
cycles behind a write are forwarded, so the error is found by the first read from the RAM after
that.

Slot commits and leg remaps
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The host writes an instrument's four pair slots once, into INST_SLOTS, and commits them with the
SLOTS bit of INST_COMMIT. The book then runs one sequence that brings every copy over. A lane whose
slot changes is said to move. A slot moves when its valid bit changes, or when it stays valid and
its row or leg changes. The old slots are those stored before the commit, taken as invalid when the
entry was never written or fails parity over its slots. A fault only over band and limits leaves
them trusted, so the lanes of the old slots still get their marks.

In the table below, cycle C is the cycle in which the commit reads the old entry (the first cycle
without a token after the request is taken), D is the cycle of ``risk_book_slot_done``, and R is the
refresh read.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Event
   * - C
     - The old entry is read.
   * - C+3
     - ``book_lane_remap`` marks the old row and leg of every lane that moves from a valid slot.
   * - C+4
     - ``book_lane_remap`` marks the new row and leg of every lane that moves to a valid slot. The
       new entry is written, and a token read in C+4 or later uses it.
   * - C+5
     - ``book_risk_slot_upd`` shows the instrument and all four new slots. The gate reloads its
       position mirrors through its update stage and answers with ``risk_book_slot_done``.
   * - D+1
     - ``book_lane_limit`` carries the limits to every valid new slot, moved or not.
   * - R
     - The first cycle from D+1 on with no token on ``ext_book_token``. The refresh reads the book
       row like a token that merges nothing.
   * - R+2
     - A refresh record goes to every lane that moved to a valid slot.
   * - R+3
     - The host write answers. Without a refresh it answers in D+1.

When the gate answers one cycle after the update (D = C+6) and no token is in the way, the write
answers in C+10. A lane can get two marks, old slot then new slot, in consecutive cycles. The lane
inhibits a pair while either of its legs is marked, and it clears a mark when a refresh for that row
and leg arrives. A mark also applies to a message shown on ``book_lane_msg`` in its own cycle. The
marks reach the lanes before any message that carries a new slot, and the refresh comes after the
new limits and after the gate has reloaded its mirrors. A pair that gets a new leg therefore makes
no decision before all three copies belong to the new instrument.

A commit with the SLOTS bit that moves no lane still sends ``book_risk_slot_upd``, so the host can
rewrite the gate's copy, and fans out the limits at D+1. It sends no mark and no refresh. A commit
without the SLOTS bit sends no slot update. It fans out the limits in the cycle after its write when
it selects a limit field, and otherwise nothing. The book takes no other host request during a
sequence, so a second slot update never starts before the gate has answered the first.

The refresh record carries what a token read in cycle R would see:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``refresh``
     - Set.
   * - ``slot``
     - The lane's new slot.
   * - ``instrument``, ``channel``, ``session``
     - From the new entry.
   * - ``top``
     - The row's newest view, with every write still in flight and the verdict of cycle R+1
       applied.
   * - ``committed``
     - The committed top, with the same writes and verdict applied.
   * - ``speculative``, ``epoch``
     - ``speculative`` is set while the row holds a speculative copy. ``epoch`` is then the epoch
       that wrote it, and it has no meaning otherwise. The book keeps one writer epoch for all
       flagged rows, because every verdict clears every flag.
   * - ``inhibit``
     - The view is crossed, or the row has a parity error.
   * - ``size_only``, ``replay``, ``stamp``
     - Zero.

The lane writes both copies of the leg's mirror from the record, makes no decision on it, and clears
the mark. A verdict shown in R+2 or later is applied by the lane to the refreshed leg as to any
message of that epoch.

The refresh has no ready from the extractor and waits for a free cycle, as every host table access
does. Its wait is the run of back-to-back tokens in progress at D+1. The extractor does not bound
such a run, so neither does the book. The host write answers only after the refresh, so a long run
delays the answer but never the tokens.

Tokens on the instrument may arrive at any point of the sequence. A token read before C+4 uses the
old entry and reaches the old slots, which are marked from C+3 on (a token read in C or earlier
reaches the lanes before the marks and still sees the old mapping everywhere). A token read from C+4
on carries the new slots and writes the new leg's mirror while the pair is still marked. The refresh
follows every token read before R through forwarding, and the tokens read after R reach the lanes
after it. The lane therefore ends with the same view of the leg as the book.

To move a leg from instrument X to instrument Y, the host commits X without the slot and then Y with
it. The pair stays marked from X's commit to Y's refresh. The other order leaves the slot marked
after X's commit with no refresh to follow, until Y is committed again.

Reset drops a sequence wherever it is. Every unit takes the same reset, so the lanes' marks and the
gate's slot copy start again from reset, and the instrument entry reads as not written until the
host commits it again. The host write is not answered.

Events
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 15 10 15 30 30

   * - Code
     - Flags
     - Id
     - Data0
     - Data1
   * - EVT_BAND
     - 0
     - instrument
     - {bid_price, ask_price} of the token
     - {BAND_LOW, BAND_HIGH}
   * - EVT_CROSSED
     - 0
     - instrument
     - {bid_price, ask_price} after the update
     - {bid_size, ask_size} after the update
   * - EVT_PARITY
     - bit 0 book row, bit 1 band or limits, bit 2 channel, session or slots
     - instrument
     - 0
     - 0

For every event ``aux`` holds the token's stamp in bits [31:16], its template in bits [13:10], its
channel in bits [9:8] and its epoch in bits [7:0]. A refresh raises only EVT_PARITY, with ``aux``
zero. One event at most is raised per token, with parity first, then band, then crossed. The book
queues four events. An event that finds the queue full is dropped, and ``evt_drop`` pulses for one
cycle.

``book_time_stat`` has one bit per event code (``parity``, ``crossed``, ``band``). The bit pulses in
cycle 8 of the token or refresh that raised the event, whether or not the queue takes the event, and
the BAND_COUNT, CROSSED_COUNT and PARITY_COUNT registers count the same pulses. At most one bit is
set in a cycle.

Reset
^^^^^

Reset drops every token in flight and any slot commit sequence, clears PARITY_INJECT, and marks
every book row and every instrument entry as not written, so the RAM contents left from before are
never used. Until the host commits an instrument
again its tokens are dropped without a message, and its first token afterwards merges into an empty
row. Counters and staging registers return to zero. The host port answers normally from the first
cycle after reset.

Host window
^^^^^^^^^^^

An instrument entry is written through the staging registers INST_* and committed by a write to
INST_COMMIT, whose mask selects the fields taken from staging. The other fields keep their stored
values, so limits can be changed one at a time. A commit of an entry that was never written takes
the unselected fields as zero. A commit of an entry with a parity error also takes them as zero,
writes the entry, and answers with an error. INST_READ loads the staging registers from the table,
so a read-modify-write by the host starts with it.

Table accesses, and the refresh of a slot commit, use the RAM read port only in a cycle without a
token. BOOK_READ and BOOK_CLEAR also
wait until no token is in cycle 6 or 7 and no row write is in cycle 8, so they never meet a write in
flight. A token that reads an instrument entry in the cycle of a commit sees the new entry, and a
token that read it earlier uses the old one whole. The commands take the instrument in bits [9:0].
A number past the last instrument (only possible with fewer than 1,024 instruments) answers with an
error, as does any offset not listed.

.. list-table:: Book window (0x5)
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - INST_CHANNEL
     - RW
     - 0x00000000
     - Staging: channel in bits [1:0], session in bits [5:4].
   * - 0x0004
     - INST_SLOTS
     - RW
     - 0x00000000
     - Staging: the four pair slots, one byte per lane.
   * - 0x0008
     - INST_BAND_LOW
     - RW
     - 0x00000000
     - Staging: lowest price accepted.
   * - 0x000C
     - INST_BAND_HIGH
     - RW
     - 0x00000000
     - Staging: highest price accepted.
   * - 0x0010
     - INST_MAX_QTY
     - RW
     - 0x00000000
     - Staging: largest order quantity.
   * - 0x0014
     - INST_MAX_POSITION
     - RW
     - 0x00000000
     - Staging: largest absolute position.
   * - 0x0018
     - INST_MAX_NOTIONAL_LO
     - RW
     - 0x00000000
     - Staging: largest notional, bits [31:0].
   * - 0x001C
     - INST_MAX_NOTIONAL_HI
     - RW
     - 0x00000000
     - Staging: largest notional, bits [63:32].
   * - 0x0020
     - INST_COLLAR_LO
     - RW
     - 0x00000000
     - Staging: price collar in half ticks, bits [31:0].
   * - 0x0024
     - INST_COLLAR_HI
     - RW
     - 0x00000000
     - Staging: price collar, bit 32 in bit 0.
   * - 0x0030
     - INST_COMMIT
     - WO
     - 0x00000000
     - Writes the staged fields selected by the mask into one instrument entry.
   * - 0x0034
     - INST_READ
     - WO
     - 0x00000000
     - Loads an instrument entry into the staging registers (instrument in bits [9:0]).
   * - 0x0040
     - BOOK_READ
     - WO
     - 0x00000000
     - Loads a book row into BOOK_FLAGS and the BOOK_* and SPEC_* registers (instrument in bits [9:0]).
   * - 0x0044
     - BOOK_CLEAR
     - WO
     - 0x00000000
     - Empties a book row, clears its flag and its parity inhibit (instrument in bits [9:0]).
   * - 0x0048
     - BOOK_FLAGS
     - RO
     - 0x00000000
     - State of the row loaded by BOOK_READ.
   * - 0x004C
     - PARITY_INJECT
     - RW
     - 0x00000000
     - Inverts the parity of the next write to a table (see Error injection).
   * - 0x0050
     - BOOK_BID_PRICE
     - RO
     - 0x00000000
     - Committed best bid of the row loaded by BOOK_READ.
   * - 0x0054
     - BOOK_ASK_PRICE
     - RO
     - 0x00000000
     - Committed best ask.
   * - 0x0058
     - BOOK_BID_SIZE
     - RO
     - 0x00000000
     - Committed bid size.
   * - 0x005C
     - BOOK_ASK_SIZE
     - RO
     - 0x00000000
     - Committed ask size.
   * - 0x0060
     - SPEC_BID_PRICE
     - RO
     - 0x00000000
     - Best bid as the next token would see it (speculative when the flag is set).
   * - 0x0064
     - SPEC_ASK_PRICE
     - RO
     - 0x00000000
     - Best ask as the next token would see it.
   * - 0x0068
     - SPEC_BID_SIZE
     - RO
     - 0x00000000
     - Bid size as the next token would see it.
   * - 0x006C
     - SPEC_ASK_SIZE
     - RO
     - 0x00000000
     - Ask size as the next token would see it.
   * - 0x0080
     - BAND_COUNT
     - RO
     - 0x00000000
     - Tokens dropped by the band check, wrapping.
   * - 0x0084
     - CROSSED_COUNT
     - RO
     - 0x00000000
     - EVT_CROSSED events raised, wrapping.
   * - 0x0088
     - PARITY_COUNT
     - RO
     - 0x00000000
     - Parity errors found by tokens, wrapping.

.. list-table:: INST_SLOTS fields (lane ``l`` in bits [8l+7:8l])
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 8l+7
     - VALID
     - The instrument is a leg of a pair in lane ``l``.
   * - 8l+6:8l+1
     - ROW
     - Row of that pair in the lane (pair number divided by 4).
   * - 8l
     - LEG
     - 0 for leg A, 1 for leg B.

.. list-table:: INST_COMMIT fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 9:0
     - INSTRUMENT
     - Entry to write.
   * - 16
     - CHANNEL
     - Take channel and session.
   * - 17
     - SLOTS
     - Take the four pair slots and run the remap sequence.
   * - 18
     - BAND
     - Take the band, low and high.
   * - 19
     - MAX_QTY
     - Take the largest quantity.
   * - 20
     - MAX_POSITION
     - Take the largest position.
   * - 21
     - MAX_NOTIONAL
     - Take the largest notional.
   * - 22
     - COLLAR
     - Take the collar.

.. list-table:: BOOK_FLAGS fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 0
     - VALID
     - The row has been written since reset or its last clear.
   * - 1
     - SPECULATIVE
     - The row was written by the open epoch.
   * - 2
     - COMMITTED_SLOT
     - Which of the two stored copies is committed.
   * - 3
     - PARITY_INHIBIT
     - A parity error was found in the row since its last clear.

BOOK_READ answers with an error when the row has a parity error, and the BOOK_* and SPEC_*
registers then read as zero.

.. list-table:: PARITY_INJECT fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 0
     - BOOK_ROW
     - The next book row write stores inverted parity. Clears with that write.
   * - 1
     - INST_LIMITS
     - The next instrument entry commit stores inverted parity over band and limits. Clears with
       that commit.
   * - 2
     - INST_SLOTS
     - The next instrument entry commit stores inverted parity over channel, session and slots.
       Clears with that commit.
