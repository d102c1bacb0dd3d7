Speculative top of book
~~~~~~~~~~~~~~~~~~~~~~~

The book keeps the best bid, best ask and their sizes for each of the 1,024 instruments, and it
owns the instrument table (channel, session, the four pair slots, the price band and the limits).
Every message token from the extractor is merged into its instrument's row, and the result goes to
all four pair lanes two cycles later. Each book row holds two copies of the top of book. One is the
committed copy and the other is written by the epoch that is still open, so a bad frame is undone
by dropping a flag rather than by rewriting rows.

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

All four ``book_lane_msg`` entries are valid together and carry the same message, except for the
slot, which is the instrument's slot for that lane. A lane whose slot is not valid ignores the
message.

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

No message is sent for a token whose epoch is bad, whose instrument is past the last one, whose
instrument entry was never committed or has a parity error, or whose price is outside the band.

Checks
^^^^^^

Every price that a token carries (the bid of a one-sided bid token, both of a two-sided token) must
lie within the instrument's band, ``BAND_LOW`` to ``BAND_HIGH`` inclusive. Otherwise the whole token
is dropped and EVT_BAND is raised. Size-only tokens are not checked.

The book is crossed when both prices are present and the bid is greater than or equal to the ask.
A crossed update is applied and sent with ``inhibit`` set. EVT_CROSSED is raised only by an update
that turns an uncrossed view into a crossed one.

Both tables carry one parity bit per entry, generated on write and checked on every read that comes
from the RAM. A parity error in a book row makes the row read as empty: the token is merged into
zeros, the message is sent with ``inhibit`` set, and the row stays inhibited until the host clears it
with BOOK_CLEAR. A parity error in an instrument entry drops the token and raises EVT_PARITY. The
entry keeps failing until the host commits it again. Such a commit takes the unselected fields as
zero, so it normally selects every field.

Limit fan-out
^^^^^^^^^^^^^

When a commit changes the slots or any limit field, the book writes ``book_lane_limit`` in the next
cycle to every lane whose new slot of that instrument is valid. The update carries the slot's row
and leg and the whole limit record. When a pair's leg moves to another instrument, the host first
commits the old instrument with that slot cleared and then commits the new instrument's slots, so
the lane receives the new instrument's limits. The lane's leg mirror still holds the old
instrument's prices until the first message on the new instrument, and the risk gate's position
mirror follows its own slot table (see the risk gate). The host should therefore keep the pair
disabled until a message on the new instrument has arrived.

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
     - bit 0 book row, bit 1 instrument entry
     - instrument
     - 0
     - 0

For every event ``aux`` holds the token's stamp in bits [31:16], its template in bits [13:10], its
channel in bits [9:8] and its epoch in bits [7:0]. One event at most is raised per token, with
parity first, then band, then crossed. The book queues four events. An event that finds the queue
full is dropped, and ``evt_drop`` pulses for one cycle.

Reset
^^^^^

Reset drops every token in flight and marks every book row and every instrument entry as not
written, so the RAM contents left from before are never used. Until the host commits an instrument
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

Table accesses use the RAM read port only in a cycle without a token. BOOK_READ and BOOK_CLEAR also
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
     - Take the four pair slots.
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
