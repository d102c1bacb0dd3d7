Speculative top of book
~~~~~~~~~~~~~~~~~~~~~~~

The book keeps the best bid and ask prices and their sizes for each of the 1,024 instruments, and it
owns the instrument table (channel, session, the four pair slots, the price band and the limits).
Every price token from the extractor is merged into its instrument's price row, and the result goes
to all four pair lanes two cycles later. Sizes arrive on a port of their own and are kept in a
separate size array that only the host reads, because the lanes never use them.

Each row of either array holds two copies: the committed one and one written by the open frame of
the instrument's channel. Beside every row we keep a few flops: a valid bit, the committed pointer,
the speculative flag and the 2-bit epoch id of the frame that wrote the speculative copy. A verdict
then reaches every row in the cycle it is shown, so a bad frame is undone by dropping flags rather
than by rewriting rows. Because a channel has at most one open frame and every instrument belongs
to one channel, a row never has two open writers, even with three frames open at once.

The book is also the one place the host writes an instrument's pair slots. When a commit moves a
slot, the book brings the lanes and the risk gate over to the new mapping in hardware (see Slot
commits and leg remaps).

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
     - One price token a cycle at most, in cycle 6 (cycle 5 when ``early`` is set). There is no
       ready.
   * - ``ext_book_size``
     - in
     - One size token a cycle at most, at any time. There is no ready.
   * - ``book_ext_hold``
     - out
     - From a register. Set while a host access waits for its cycle, so that the extractor shows no
       waiting token in the next cycle (see Host cycles).
   * - ``arb_all_verdict``
     - in
     - Good and bad masks over the epoch pool, applied in the cycle they are shown.
   * - ``book_lane_msg[4]``
     - out
     - Message or refresh record to each lane, two cycles after its token or refresh read.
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
     - One pulse per parity error, crossed book, band drop and channel mismatch (see Events).

The module is ``tbt_book #(NUM_INSTRUMENTS, NUM_LANES)``.

Price path
^^^^^^^^^^

A token shown on ``ext_book_token`` in cycle 6 reads its instrument entry and its price row. In cycle
7 it is merged into the newest view of the row, and in cycle 8 ``book_lane_msg`` shows the result to
every lane while the row write is decided. The row flops change at the end of cycle 8 and the RAM
takes the word in cycle 9. The book keeps no timing of its own beyond one token a cycle, so an
early token (cycle 5) simply comes out in cycle 7 with ``early`` still set, and line B's token
behind it follows in cycle 8. A host access to the RAMs never moves a token, because it only takes a
cycle without one (see Host cycles).

A one-sided token takes the price of its side, and a two-sided token takes both. A row that was
never written, or was cleared by the host, reads as all zeros, and a side with a zero price is
absent. Writes still in flight (the one decided in this cycle, the one waiting for the RAM and the
one the RAM took last cycle) are forwarded newest first, so a token right behind another on the
same instrument sees its update.

Every write stores both copies, with the committed one in slot 0, and clears the row's pointer. The
token decides what the copies hold:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Token
     - Effect on the row
   * - ``open`` set
     - The newest view is merged and becomes the speculative copy. The committed copy is kept. The
       flag is set and the row takes the token's epoch.
   * - ``open`` clear
     - Both copies are merged. A flag already on the row stays, with its epoch.

The second case covers a replay of a frame checked good and a late token of a frame whose good
verdict has already been applied. Such a token can land on a row that the channel's next frame has
already flagged. Merging it into both copies keeps its update whichever way the next frame ends.
For example, if frame K (closed good) sends a late ask of 6600 after frame K+1 (open) wrote a bid
of 6001, the row then holds bid 6001 and ask 6600 in the view and K's bid with ask 6600 in the
committed copy. A bad verdict on K+1 leaves the latter, a good one the former.

A token with ``open`` set on a row that another epoch has flagged is written in the same way, and
the row takes the token's epoch. The channel check rules this out unless the
host moves an instrument to another channel while a frame is open.

Verdicts
^^^^^^^^

The masks on ``arb_all_verdict`` are applied to every row in the cycle they are shown. A flagged row
whose epoch is in the good mask swaps its pointer and clears its flag, and one whose epoch is in the
bad mask clears its flag, so it falls back to the committed copy. Two frames ending in one cycle
are applied together, each to its own rows.

Every stage of a token applies the masks too. In cycles 6 and 7 a token with ``open`` set and its
epoch in the good mask is treated as closed from then on, and one with its epoch in the bad mask is
squashed. It writes nothing, sends no message and raises no event. In cycle 8 the message is
already shown (the lanes apply that cycle's masks to it themselves), but the masks still decide the
write. A bad verdict drops it, and a good one makes its view the committed copy. The forwarded
writes take the masks of each cycle in the same way, so a token reading its row in cycle F+2 or later
(F+1 being the verdict cycle) sees the committed state.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Verdict of the token's epoch
     - Good
     - Bad
   * - cycle 6 (input)
     - Message with ``open`` clear and ``committed`` equal to ``top``. Both copies are written.
     - No message and no write.
   * - cycle 7 (merge)
     - As in cycle 6.
     - As in cycle 6.
   * - cycle 8 (message)
     - Message with ``open`` set. The write stores the view as the committed copy and no flag.
     - Message with ``open`` set. No write.
   * - cycle 9 or later
     - Message with ``open`` set. The row's flag is applied like any other.
     - Message with ``open`` set. The row falls back to the committed copy.

For an early token every cycle is one earlier.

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
   * - ``early``, ``epoch``, ``replay``, ``stamp``, ``instrument``
     - Copied from the token.
   * - ``open``
     - The token's ``open`` after the masks of cycles 6 and 7.
   * - ``channel``, ``session``
     - From the instrument entry.
   * - ``slot``
     - The instrument's pair slot for this lane.
   * - ``inhibit``
     - The new top is crossed, the row has a parity error (now or since its last clear), or one
       copy of the entry's channel, session and slots fails parity.
   * - ``top``
     - The newest view of the prices after the merge.
   * - ``committed``
     - The committed prices after the merge. They equal ``top`` when ``open`` is clear and the row
       has no flag.
   * - ``refresh``, ``speculative``
     - Zero in a message.

No message is sent for a token that is squashed, whose instrument is past the last one, whose
instrument entry was never committed, fails parity over both copies of its slots or names another
channel, or whose price is outside the band. A token whose entry fails parity only over band and
limits sends its message unmerged, with ``inhibit`` set (see Checks).

Size path
^^^^^^^^^

Size tokens on ``ext_book_size`` go through a second array of the same shape, in the same four
cycles, under the same rules: ``open`` set writes the speculative size copy and flags the size row
with the token's epoch, ``open`` clear merges both copies, and the verdict masks reach every size
row and every size token in flight in the cycle they are shown. Each size whose valid bit is set
is taken. The size rows have their own pointer, flag and epoch, so a frame's sizes can land before or
after its price token, or without one, and still commit or roll back with the frame. For example, a
bid size of 77 that lands in cycle 4 of a frame whose price comes in cycle 6 is committed by the
frame's good verdict together with the price, and dropped together with it by a bad one.

A size token carries the prices of its message's price token, and the size path checks them
against the instrument's band with the rule of the price path, on each side whose valid bit is set
(see Checks). A size token that fails writes nothing and raises no event, because its price token
fails the same check and raises EVT_BAND for the quote. A quote outside the band therefore leaves
both rows unchanged, whether its size token lands before or after its price token. Size tokens
send no message.

The instrument RAM's read port belongs to the price path, so the size path keeps its own copies of
the two entry fields it needs, both written at every commit: the channel in flops and the band in
a RAM with one word per instrument (``BAND_LOW``, ``BAND_HIGH`` and a parity bit over both). A size
token reads its band copy in cycle 6 beside its size row. A commit written in that cycle is
forwarded, so, as on the price path, a token read in the cycle of a commit or later uses the new
entry and one read earlier the old one. The price path checks the channel against the same
committed value, because a single-bit fault in the stored entry leaves one good copy of it (see
Checks). A size token is dropped without an event when its instrument is past the last one or its
entry was never committed. The host reads the sizes back with BOOK_READ.

For example, instrument 7 has the band 1000 to 9000 and a committed bid of 2000 with size 100. A
two-sided quote of bid 999, ask 2100 with sizes 555 and 556 gives a price token that fails the band
(EVT_BAND, BAND_COUNT plus one) and a size token carrying bid 999 and ask 2100 that fails it too.
BOOK_BID_SIZE still reads 100 after the frame's good verdict.

Channels
^^^^^^^^

A price or size token whose ``channel`` differs from its instrument entry's channel is dropped. It
writes nothing, sends no message, raises EVT_CHANNEL_MISMATCH and pulses ``book_time_stat.foreign``.
On the price path only a parity error over both copies of the entry's channel, session and slots
goes ahead of the check, because the stored channel cannot be trusted then. A dropped price token
does not read its row, so it finds no row parity error and raises no other event. A squashed token
is not checked.

Checks
^^^^^^

Every price that a token carries (the bid of a one-sided bid token, both of a two-sided token) must
lie within the instrument's band, ``BAND_LOW`` to ``BAND_HIGH`` inclusive. Otherwise the whole token
is dropped and EVT_BAND is raised. A size token is checked in the same way against the size path's
band copy, on the prices of the sides whose valid bits it sets, and is dropped silently.

The book is crossed when both prices are present and the bid is greater than or equal to the ask.
A crossed update is applied and sent with ``inhibit`` set. EVT_CROSSED is raised only by an update
that turns an uncrossed view into a crossed one.

A price row and a size row carry one parity bit each. An instrument entry holds its channel, session
and slots twice, each copy with a parity bit, and one more parity bit over the band and limits. A
single-bit fault anywhere in the entry therefore leaves a trusted copy of the slots, and the book can
tell the lanes which pairs to inhibit. The first copy is used unless its parity fails. The size
path's band copy has a parity bit of its own. Parity is generated on write and checked on every
read that comes from the RAM. A read served by forwarding is not checked. The cases differ in what
reaches the lanes:

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Table
     - Effect
     - Until
   * - price row
     - The row reads as empty. A token is merged into zeros, its write stores good parity again,
       and its message carries ``inhibit``, as does every later message and refresh record on the
       instrument. The lane holds the leg's inhibit bit from the last message, so the instrument's
       pairs are inhibited and no other pair is. EVT_PARITY is raised with flag bit 0.
     - BOOK_CLEAR of the row. The next message on the instrument then clears the lanes' inhibit
       bit, unless the book is crossed.
   * - size row
     - The sizes read as zero. The size token is merged into zeros and its write stores good parity
       again. EVT_PARITY is raised with flag bit 3. Sizes never inhibit a pair, so the lanes are not
       told.
     - The next size token on the instrument that is written. A size token dropped by the band
       check still reads its row and reports the fault again.
   * - instrument entry, band or limits
     - A token on the instrument is not merged and writes nothing, and EVT_PARITY is raised with
       flag bit 1. Its message is still sent, with the row's view unchanged and ``inhibit`` set, so
       the instrument's pairs are inhibited and no other pair is.
     - The next commit of the entry. It takes the unselected fields as zero, so it normally selects
       every field. The next message after it clears the lanes' inhibit bit.
   * - instrument entry, one copy of channel, session and slots
     - The other copy is used. A token on the instrument is checked, merged and sent as usual, with
       ``inhibit`` set, and raises EVT_PARITY with flag bit 2 in place of EVT_BAND or EVT_CROSSED.
       The instrument's pairs are inhibited and no other pair is.
     - The next commit of the entry. The next message after it clears the lanes' inhibit bit.
   * - instrument entry, both copies of channel, session and slots
     - Every price token on the instrument is dropped with EVT_PARITY (flag bit 2) and sends no
       message. The slots cannot be trusted, so the lanes are not told, and they keep the
       instrument's last prices. This takes two faults in one entry.
     - The next commit of the entry, as above.
   * - size path's band copy
     - A size token on the instrument that passes the channel check is dropped without reading its
       size row, and EVT_PARITY is raised with flag bits 3 and 1. Price tokens on the instrument
       are not affected, and the lanes are not told.
     - The next commit of the entry, which rewrites the copy with the band it writes into the
       entry.

A fault in the instrument RAM word raises EVT_PARITY for a message's price token only, and a fault
in the band copy for its size token only. The two words are written by the same commit but fail
separately, so a single fault drops only its own path's part of a quote. A fault in the band and
limits of the instrument word leaves the quote's sizes to the band copy, and they are written when
they pass it. A token that finds faults in more than one part raises one EVT_PARITY with a flag bit
for each part. A token of another channel is dropped with EVT_CHANNEL_MISMATCH before it looks at
any fault other than one in both route copies.

A refresh read that finds a price row parity error sets the row's inhibit and raises EVT_PARITY like
a token, but it writes nothing, so every later read finds the error again until a token rewrites the
row.

Error injection
^^^^^^^^^^^^^^^

PARITY_INJECT has one bit for each array, one for each of the three parity bits of the instrument
table and one for the size path's band copy. While a bit is set, the next write to that table
stores that parity inverted, and the bit then clears itself in the cycle of that write. For the
arrays that is the next row write of any token (cycle 9), and for the instrument table and the
band copy the next commit. The band and limits bit (bit 1) inverts the band copy's parity at that
commit as well, because the copy holds part of the band and limits. A quote on the entry is then
dropped by both paths, its price token sent unmerged with EVT_PARITY (flag bit 1) and its size
token dropped with EVT_PARITY (flag bits 3 and 1), so neither row changes. Bit 5 inverts the band
copy's parity alone. BOOK_CLEAR writes no RAM word and does not take the bit. A host write to
PARITY_INJECT replaces every bit.

A top-level test uses the register to make a parity error on a chosen entry. To hit price row ``i``,
it sets bit 0 and then sends a token on ``i`` before any other token writes a row. Reads up to three
cycles behind a write are forwarded, so the error is found by the first read from the RAM after
that. Bit 3 does the same for the size rows with a size token. Bit 5 is set before a commit of
instrument ``i``, and the first size token on ``i`` after it finds the fault.

Slot commits and leg remaps
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The host writes an instrument's four pair slots once, into INST_SLOTS, and commits them with the
SLOTS bit of INST_COMMIT. The book then runs one sequence that brings every copy over. A lane whose
slot changes is said to move. A slot moves when its valid bit changes, or when it stays valid and
its row or leg changes. The old slots are those stored before the commit, taken as invalid when the
entry was never written or fails parity over both copies of its slots. The slots of the copy with
good parity are used otherwise, and a fault only over band and limits leaves them trusted too, so the
lanes of the old slots still get their marks.

In the table below, cycle C is the cycle in which the commit reads the old entry, D is the cycle of
``risk_book_slot_done``, and R is the
refresh read.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Event
   * - C
     - The old entry is read, in the first host cycle after the request is taken (see Host cycles).
       Without a host cycle by s+255 the commit gives up and nothing below happens.
   * - C+3
     - ``book_lane_remap`` marks the old row and leg of every lane that moves from a valid slot.
   * - C+4
     - ``book_lane_remap`` marks the new row and leg of every lane that moves to a valid slot. The
       new entry is written, and a token read in C+4 or later uses it.
   * - C+5
     - ``book_risk_slot_upd`` shows the instrument and all four new slots. The gate reloads its
       position mirrors through its update stage and answers with ``risk_book_slot_done``.
   * - D+1
     - ``book_lane_limit`` carries the limits to every valid new slot, moved or not. The host write
       answers.
   * - R
     - The first host cycle from D+1 on (see Host cycles). The refresh reads the book row like a
       token that merges nothing.
   * - R+2
     - A refresh record goes to every lane that moved to a valid slot.

The gate answers four cycles after the update when no order done is in its way (see the risk gate's
Positions section), so D = C+9 and the write answers in C+10. An order done in the gate's update
stage in C+6 delays the answer by one cycle. Two order dones are at least 17 cycles apart, because
the order port starts the next order after the last FCS byte of the one before (order transmitter
section), so D <= C+10 in every case. A lane can
get two marks, old slot then new slot, in consecutive cycles. The lane inhibits a pair while either
of its legs is marked, and it clears a mark when a refresh for that row and leg arrives. A mark also
applies to a message shown on ``book_lane_msg`` in its own cycle. The marks reach the lanes before
any message that carries a new slot, and the refresh comes after the new limits and after the gate
has reloaded its mirrors. A pair that gets a new leg therefore makes no decision before all three
copies belong to the new instrument.

A commit with the SLOTS bit that moves no lane still sends ``book_risk_slot_upd``, so the host can
rewrite the gate's copy, and fans out the limits at D+1. It sends no mark and no refresh. A commit
without the SLOTS bit sends no slot update. It fans out the limits in the cycle after its write when
it selects a limit field, and otherwise nothing. The book takes no other host request from the
commit's request to R+2, so a second slot update never starts before the gate has answered the
first. A request shown after the answer waits for R+3 (see Host cycles).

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
     - The price row's newest view, with every write still in flight and the verdict of cycle R+1
       applied.
   * - ``committed``
     - The committed top, with the same writes and verdict applied.
   * - ``speculative``, ``open``, ``epoch``
     - ``speculative`` and ``open`` are set while the row holds a speculative copy. ``epoch`` is then
       the epoch that wrote it, and it has no meaning otherwise.
   * - ``inhibit``
     - The view is crossed, or the row has a parity error.
   * - ``early``, ``replay``, ``stamp``
     - Zero.

The lane writes both copies of the leg's mirror from the record, makes no decision on it, and clears
the mark. A verdict shown in R+2 or later is applied by the lane to the refreshed leg as to any
message of that epoch.

The table read in C and the refresh in R wait only for live tokens, because ``book_ext_hold`` keeps
waiting and buffer tokens off the port while they wait (see Host cycles). R is therefore the first
cycle from D+1 on that shows no token, and from D+2 on only live tokens can delay it.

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
host commits it again. A host write not answered by then is never answered, and a refresh still
owed after the answer is not sent.

Events
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 19 15 10 28 28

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
     - {bid_price, ask_price} before the update
   * - EVT_PARITY
     - bit 0 price row, bit 1 band or limits, bit 2 a copy of channel, session and slots, bit 3
       size row, bits 3 and 1 together the size path's band copy
     - instrument
     - 0
     - 0
   * - EVT_CHANNEL_MISMATCH
     - 0 for a price token, bit 3 for a size token
     - instrument
     - token channel in bits [33:32], entry channel in bits [1:0]
     - {bid_price, ask_price} or {bid_size, ask_size} of the token

For every event of the price path ``aux`` holds the token's stamp in bits [31:16], its context in
bits [15:14], its template in bits [13:10], its channel in bits [9:8], ``early`` in bit 3, ``open``
after the masks of cycles 6 and 7 in bit 2 and the epoch in bits [1:0]. A refresh raises only
EVT_PARITY, with ``aux`` zero. Events of
the size path carry the token's channel in bits [9:8], ``open`` in bit 2 and the epoch in bits
[1:0]. One event at most is raised per token. On the price path a fault in both copies of the
entry's channel goes first, then the channel check, then the other parity errors, band and crossed.
On the size path the channel check goes first, then the band copy's parity, then the size row's
parity.

Each path queues its own events, four for prices and two for sizes, and the price queue goes first
on ``evt`` unless a size event is already shown. An event that finds its queue full is dropped, and
a pop in the same cycle (cycle 8 of its token) does not make room for it. ``evt_drop``
(``tbt_unit_drop_t``) gives the number of events dropped in a cycle, 0 to 2, in cycle 9 of the
tokens or refresh that raised them. For example, when the events of a price token and a size token
shown in cycle 6 both find their queues full, ``evt_drop`` is 2 in cycle 9.

``book_time_stat`` has one bit per event code (``parity``, ``crossed``, ``band``, ``foreign``). Each
bit pulses once for every event of its code while its backlog has room, whether or not the queue
takes the event, and
BAND_COUNT, CROSSED_COUNT and PARITY_COUNT count the same pulses. A band or crossed event comes only
from the price path, and its bit pulses in cycle 9 of its token. Parity errors and channel
mismatches can come from both paths in one cycle, so ``parity`` and ``foreign`` each have a backlog.
Such a bit is set in a cycle when an event of its code is raised in that cycle (cycle 9 of its token
or refresh) or its backlog is not empty, and the events not yet pulsed wait in the backlog. A price
token and a size token dropped for another channel in the same cycle therefore pulse ``foreign`` in
two consecutive cycles, and a counter fed by the bit adds two. The backlog holds 255 pulses per bit,
and pulses past it are lost. Both lines live at full rate, with instruments whose parity or channel
is bad on both paths, raise more than one such event a cycle and fill it, as the known issues
describe.

Reset
^^^^^

Reset drops every token in flight and any slot commit sequence, clears ``book_ext_hold`` and
PARITY_INJECT, and marks every row of both arrays and every instrument entry as not written, so the
RAM contents left from before are never used. Until the host commits an instrument again its tokens
are dropped without a message, and its first tokens afterwards merge into empty rows. Counters,
backlogs and staging registers return to zero. The host port answers normally from the first cycle
after reset.

Host cycles
^^^^^^^^^^^

The RAM read ports serve one token or one host access a cycle. An instrument table read (INST_READ,
or the old-entry read C of INST_COMMIT) and the refresh read R of a slot commit each take a host
cycle, which is a cycle in which ``ext_book_token`` shows no token. Such an access waits from cycle
W, the cycle after the request is taken (D+1 for the refresh, where D is the cycle of the risk
gate's answer), and takes a host cycle from W on. We call the cycle it takes R below, for either
kind of access.

To keep waiting tokens out of the way, the book raises ``book_ext_hold``, which comes from a flop.
The extractor keeps a cycle t+1 from its waiting tokens when the hold is set in t and a token is
shown in t. We call t+1 a kept cycle. A kept cycle shows a live token or nothing, and the book
takes every cycle that has the hold set and shows no token, so a kept cycle without a token is the
host's unless an access gave up in the cycle before (see Wait limit below). The host's own cycle
shows no token, so the cycle after it is never kept. An access under the hold runs as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Cycle
     - ``book_ext_hold``
     - ``ext_book_token`` and the access
   * - W
     - set
     - Any token, because W is not kept. The access takes W if no token is shown.
   * - W+1 to R-1
     - set
     - A live token in each cycle, because every one of these cycles is kept.
   * - R
     - set
     - No token. The access reads the RAM.
   * - R+1
     - clear
     - Any token, because R showed none.

A cycle is lost to the waiting tokens when it is kept and shows no token. The host takes such a
cycle, which is R whenever R > W, so a host access under the hold loses at most one cycle. The
book's own accesses never follow each other directly, so its hold is clear in R+1. The extractor
would also accept a hold kept set from R into R+1 for a following access, whose wait would then
start in R+1.

The extractor's live wait queues are sized for two lost cycles in a stretch (message extractor
section, Wait queues and backpressure), and the book keeps that budget. A stretch starts in a cycle
that shows no token, is not kept, and follows a cycle with an empty bad mask. Such a cycle starts
with all three of the extractor's wait queues empty, and an access can take it at no cost. The book
counts the lost cycles since the start of the current stretch and decides in cycle W-1, that
cycle's own loss and stretch start included, whether an access raises the hold.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Raises the hold in W when the stretch has lost
   * - INST_READ
     - at most 1 cycle
   * - Old-entry read C of INST_COMMIT
     - no cycle
   * - Refresh R of a slot commit
     - at most 1 cycle, which always holds

Once raised, the hold stays set until the access takes its cycle or gives up, that cycle included.
An access that does not raise the hold waits with the hold clear and takes the first cycle from W
on that starts a stretch. It then loses nothing, and the new stretch starts with no cycle lost.
Because C
needs two cycles left and is the only loss of its commit before R, the refresh always finds one
left. An access without the hold does not take a free cycle inside the stretch (one left by a token
dropped by a verdict, say), because a commit's C taken there would leave R without the budget.

Each access under the hold waits only for live tokens from W+1 on. Each live context decides at most
one qualifying token every two cycles, because two deciding bytes of one context are at least 16
bytes apart (see the Merge and latency section of the extractor), and a live token is shown in the
cycle it is decided or the next. A run of cycles that all show live tokens therefore needs both
lines' live frames to give a qualifying message every 16 bytes. It ends within two cycles of the
last live token of whichever of the two frames ends first. That line then carries the frame check
sequence, the inter-frame gap, the preamble and the next frame's headers, at least 8 cycles without
a token, and the other line alone shows at most one live token in any two cycles.

Let P be the number of payload bytes of the frame that ends first in the beats that the extractor
takes in W or later. Its last beat is taken in W + ceil(P/8) at the latest, and its last live token
is shown at most 3 cycles after that, so for every access under the hold

   R - W <= ceil(P/8) + 5 cycles,

and R - W <= 2 when a line holds no live frame in W. The largest UDP payload of a frame of
MAX_FRAME_LEN's reset value (1,522 bytes, an untagged frame with a 20-byte IPv4 header) is 1,476
bytes, which gives a wait of at most 190 cycles. A frame longer than MAX_FRAME_LEN is still
delivered up to its verdict, so it is P, not MAX_FRAME_LEN, that bounds the wait. The refresh of a
slot commit always waits under the hold and keeps this bound in every case, after the commit has
answered. An INST_READ or a commit's C that finds the budget it needs has the same bound, cut short
by its wait limit.

For example, line A carries channel 0 and line B channel 1, both at full rate with a qualifying
16-byte message every 16 bytes, so A and B show live tokens in turn in every cycle, and a replay of
channel 2 has buffer tokens waiting. The host's INST_READ is taken in cycle q with budget left, so
W = q+1, and line A's frame has 400 payload bytes still to come in W, line B's frame 1,000. W shows a
buffer token. From W+1 the replay's tokens stay in the extractor and A and B take every cycle. A's
last beat is taken in W+50 and its last token is shown in W+53, B's tokens are shown in W+54, W+56
and so on, and the read takes W+55, which is ceil(400/8) + 5 cycles after W. W+55 is kept, so it
is lost to the replay's tokens. The hold is clear in W+56, and the replay's tokens are shown again
from W+57 in the cycles that B leaves free.

An INST_READ or a C that finds its budget spent waits for the stretch to end, which traffic can put
off past the wait limit. A stretch ends only when, in some cycle, the extractor has neither a live
token nor a waiting one to show, so the wait lasts as long as the three contexts together keep
deciding tokens at least as fast as the port shows them. Back-to-back frames of short messages on
both lines can do that for up to a whole datagram, and a replay through the buffer context at full
rate can carry it across frame gaps, because it fills the cycles that the live lines leave free
there. A line's frame gap ends the stretch only if the other line and the buffer leave a cycle free
in it.

For example, line B decides a qualifying 16-byte message's token in every even cycle and line A a
token of a template that does not qualify in every odd cycle, both at full rate with the buffer
idle. B's live tokens are shown in the odd cycles and A's waiting ones in the even cycles, one cycle
after their decision, so every cycle shows a token. A slot commit's C and R each take the first even
cycle after their W and lose it. Each loss shifts A's later tokens two cycles and leaves one more of
them queued. An INST_READ that comes next in the stretch finds no cycle left and waits with the hold
clear. If line A decides its last token of the datagram in cycle e, that token is shown in e+5
instead of e+1, B's token takes e+6, and e+7 shows no token and starts a stretch, so the read takes
e+7. With P the payload bytes of line A's frame still to come in the read's W, that is at most
W + ceil(P/8) + 9. Had line A's next datagram followed with no gap, or a replay filled the free even
cycles, the read would have waited longer, and it gives up if no stretch ends by its limit.

BOOK_READ and BOOK_CLEAR keep a rule of their own and raise no hold. They wait for a cycle with no
token on either port and none in either array's pipeline. A token shown in cycle t keeps its
array's pipeline busy up to t+3, so a row access can take t+4 at the earliest.

Wait limit
""""""""""

Let s be the first cycle in which a request is shown on ``host_req`` (valid set and not yet
answered). An access that needs a host cycle of its own (INST_READ, the table read C of
INST_COMMIT, BOOK_READ or BOOK_CLEAR) and has not taken it by s + HOST_WAIT_CYCLES - 1 (s+255)
gives up. It answers with an error in s + HOST_WAIT_CYCLES (s+256) and changes nothing: no staging
register, entry, mark, slot update, limit, row, read-back register or counter. An access taken in
s+255 answers in the same way without waiting. The refresh R has no limit, because its commit has
already answered.

An access that gives up under the hold clears it in s+256. That cycle is kept when s+255 showed a
token, and it is lost when it shows none, because nothing takes it. Such an access therefore loses
at most one cycle too, and the book counts it in the stretch like any other loss.

While a slot commit runs, the book takes no other request up to its answer or, when it has a
refresh, up to R+2, the cycle of the refresh record. A request shown after the answer waits and is
taken in R+3, with its limit counted from its own s. If it still waits in s+255, it answers with an
error in s+256 and changes nothing, whatever it asked for.

Every request on the book's host port is therefore answered by s+266 (HOST_WAIT_CYCLES + 10). An
access that takes its cycle X <= s+255 answers in X+1 (BOOK_CLEAR), X+2 (INST_READ), X+3
(INST_COMMIT without the SLOTS bit) or X+4 (BOOK_READ), and a slot commit in D+1 <= C+11 (see Slot
commits and leg remaps), which sets the bound. Any other request answers in the cycle after it is
taken.

Host window
^^^^^^^^^^^

An instrument entry is written through the staging registers INST_* and committed by a write to
INST_COMMIT, whose mask selects the fields taken from staging. The other fields keep their stored
values, so limits can be changed one at a time. A commit of an entry that was never written takes
the unselected fields as zero. A commit of an entry whose instrument word has a parity error writes
the whole entry, which clears the error, and answers with an error. It takes unselected channel,
session and slots from the copy with good parity, or as zero when both copies fail, and unselected
band and limits as zero when their parity fails. A parity fault in the size path's band copy alone
does not make INST_COMMIT answer an error, because the commit rewrites the copy. INST_READ loads the
staging registers from the table, so a read-modify-write by the host starts with it. An INST_READ
that finds any parity error answers with an error and leaves the staging registers as they were.

Instrument table reads (INST_READ, and INST_COMMIT's read of the old entry) and the refresh of a
slot commit take a host cycle (see Host cycles). BOOK_READ and BOOK_CLEAR act on both arrays. They
wait for a cycle with no price or size token on the ports and none in either array's pipeline, so
they never meet a write in flight. Each of these accesses gives up with an error and no effect
when it finds no such cycle in time, and a slot commit answers before its refresh (see Host
cycles). A token that reads an instrument entry in the cycle of a commit sees the new entry, and a
token that read it earlier uses the old one whole. The commands take the instrument in bits [9:0].
A number past the last instrument (only possible with fewer than 1,024 instruments) answers with an
error, as does any offset not listed.

BOOK_CLEAR answers in the cycle after the one it waited for, and the rows are emptied at the end of
that answer cycle. A verdict shown in the cycle before the answer therefore still reaches the rows
first. A good one on a flagged row swaps its COMMITTED_SLOT before the clear empties it, and one
shown in the answer cycle loses to the clear and leaves COMMITTED_SLOT as it was. A token shown on
``ext_book_token`` or ``ext_book_size`` in the answer cycle or later reads the rows empty.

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
     - Staging: largest order quantity, which must be below 2^31.
   * - 0x0014
     - INST_MAX_POSITION
     - RW
     - 0x00000000
     - Staging: largest absolute position, which must be below 2^31 (POS_DATA is signed 32
       bits).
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
     - Loads a price row and a size row into BOOK_FLAGS and the BOOK_* and SPEC_* registers
       (instrument in bits [9:0]).
   * - 0x0044
     - BOOK_CLEAR
     - WO
     - 0x00000000
     - Empties the price row and the size row, and clears their flags except COMMITTED_SLOT and
       SIZE_COMMITTED_SLOT (instrument in bits [9:0]). EPOCH and SIZE_EPOCH keep their values.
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
     - Committed bid size, from the size row.
   * - 0x005C
     - BOOK_ASK_SIZE
     - RO
     - 0x00000000
     - Committed ask size, from the size row.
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
     - Price tokens dropped by the band check, wrapping. Size tokens it drops are not counted.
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
   :widths: 15 22 63

   * - Bits
     - Field
     - Description
   * - 0
     - VALID
     - The price row has been written since reset or its last clear.
   * - 1
     - SPECULATIVE
     - The price row holds a speculative copy.
   * - 2
     - COMMITTED_SLOT
     - Which of the two stored price copies is committed.
   * - 3
     - PARITY_INHIBIT
     - A parity error was found in the price row since its last clear.
   * - 4
     - SIZE_VALID
     - The size row has been written since reset or its last clear.
   * - 5
     - SIZE_SPECULATIVE
     - The size row holds a speculative copy.
   * - 6
     - SIZE_COMMITTED_SLOT
     - Which of the two stored size copies is committed.
   * - 7
     - SIZE_PARITY
     - A parity error was found in the size row since its last clear.
   * - 9:8
     - EPOCH
     - Epoch that wrote the speculative price copy. It has no meaning while SPECULATIVE is clear.
   * - 11:10
     - SIZE_EPOCH
     - Epoch that wrote the speculative size copy, likewise.

BOOK_READ answers with an error when either row has a parity error. The registers of that row (the
prices or the sizes) then read as zero.

.. list-table:: PARITY_INJECT fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 0
     - BOOK_ROW
     - The next price row write stores inverted parity. Clears with that write.
   * - 1
     - INST_LIMITS
     - The next instrument entry commit stores inverted parity over band and limits, and over the
       size path's band copy. Clears with that commit.
   * - 2
     - INST_SLOTS
     - The next instrument entry commit stores inverted parity over the first copy of channel,
       session and slots. Clears with that commit.
   * - 3
     - SIZE_ROW
     - The next size row write stores inverted parity. Clears with that write.
   * - 4
     - INST_SLOTS_COPY
     - The next instrument entry commit stores inverted parity over the second copy of channel,
       session and slots. Clears with that commit.
   * - 5
     - BAND_COPY
     - The next instrument entry commit stores inverted parity over the size path's band copy
       only. Clears with that commit.
