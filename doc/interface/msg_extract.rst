Message extractor
~~~~~~~~~~~~~~~~~

The extractor (``tbt_msg_extract``) reads the three contexts of the merged stream, cuts each UDP
payload into the datagram header and its messages, and sends the book a price token for every
message as soon as its deciding price has landed, and a size token with the message's sizes and
prices once both have landed. Beats are never realigned upstream, so the extractor works byte by
byte from each part's ``keep`` and ``offset``.

Each context (live A, live B and the buffer) has its own frame state with two field stages, so the
three frames are cut side by side and never wait for each other. A beat shown in cycle 3 decides its
tokens in cycle 5. The price tokens of the three contexts then meet in a merge that puts one token a
cycle on ``ext_book_token``, in cycle 6 for a live token. The size tokens go through a skid of their
own onto ``ext_book_size``. Templates and registers are shared by the three contexts.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 24 6 70

   * - Port
     - Dir
     - Meaning
   * - ``arb_ext_beat``
     - in
     - Merged beat (``tbt_mrg_beat_t``), one part per context. The live parts carry up to 8 bytes
       in lanes 0 to 7 and are always taken. The buffer part carries up to 16 bytes and is taken in
       a cycle where its ``valid`` and ``ext_arb_ready`` are both high. It must be held while it is
       refused.
   * - ``ext_arb_ready``
     - out
     - Applies to the buffer part only. Depends only on the extractor's own registers, never on
       ``valid`` (see Wait queues and backpressure).
   * - ``arb_all_verdict``
     - in
     - Good and bad masks over the epoch pool (``tbt_verdict_t``), applied by every token held.
   * - ``ext_book_token``
     - out
     - One price token (``tbt_msg_token_t``) a cycle at most, valid for one cycle. It comes from
       the merge register, or from line A's field register for an early token. The book has no
       ready.
   * - ``ext_book_size``
     - out
     - One size token (``tbt_size_token_t``) a cycle at most, registered. No ready.
   * - ``book_ext_hold``
     - in
     - From a book register. When set in cycle t, no waiting token is shown in cycle t+1, and the
       merge register takes only a live token (see Merge and latency). The book keeps to the limit
       given in Wait queues and backpressure.
   * - ``ext_mac_seq_cfg``
     - out
     - The SEQ_FIELD register, to both receive MACs.
   * - ``time_all_cycle``
     - in
     - Free-running cycle count, copied into each token's ``stamp``.
   * - ``evt``, ``evt_valid``, ``evt_ready``, ``evt_drop``
     - out, out, in, out
     - Event record to the control unit.
   * - ``host_req``, ``host_rsp``
     - in, out
     - Host window WIN_EXTRACT, answered one cycle after the request is first seen.

Datagrams and messages
^^^^^^^^^^^^^^^^^^^^^^

Within one context, a beat with ``sof`` starts a datagram, and the beat with ``eof`` ends it. Only ``keep`` lanes are
payload. The byte in lane ``i`` has payload offset ``offset + i`` (modulo 2^16). The first
HEADER_LEN payload bytes are the datagram header. The extractor does not use it except for the
sequence field, which the MACs read. Messages follow the header back to back up to the end of the
payload. Message ``k+1`` starts where message ``k`` ends, at its start plus its length field.

Every message has a length field and a type field at the same place. The length field sits at
LEN_OFFSET (0 to 14) inside the message and is one or two bytes wide, in either byte order. It
counts the whole message, itself included. The type field is one byte at TYPE_OFFSET (0 to 63).
A message must be at least 16 bytes long (MSG_MIN_BYTES), so at most one message ends in a beat and
at most two messages have bytes in one beat. Payload offsets are compared within a 32 KB span, so
UDP payloads longer than 32,767 bytes are not supported.

The type byte selects the template: the lowest-numbered valid template (with good parity) whose
type code equals it. A message whose type matches no template is skipped by its length and counted
(UNKNOWN_TYPE).

Templates and fields
^^^^^^^^^^^^^^^^^^^^

A template is one-sided or two-sided. A one-sided template names the instrument, side, price and
size fields. Its side is one byte, which must equal the template's bid code or ask code. A
two-sided template names the instrument, bid price, bid size, ask price and ask size fields. Each
field has an offset in the message, a width of 1 to 8 bytes and a byte order. Width 0 counts as 1,
and widths above 8 count as 8. Every field, the type and the length field must lie within the first
64 message bytes and inside the message. A field's value is its low 32 bits: the last four bytes of
a big-endian field, the first four of a little-endian one.

For example, a template with price at offset 12, width 6, big-endian, reads message bytes 14 to 17
as the value, byte 14 being the most significant.

Price tokens
^^^^^^^^^^^^

A field lands in the beat that holds its last byte. The deciding byte of a message is the latest
last byte among its type, instrument and prices, and for a one-sided template also its side. The
message's price token is decided two cycles after the beat in which its deciding byte lands. It
carries no sizes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Token field
     - Value
   * - ``kind``
     - TOK_ONE_SIDED or TOK_TWO_SIDED.
   * - ``side``
     - One-sided: SIDE_BID when the side byte equals the bid code, otherwise SIDE_ASK. Two-sided:
       SIDE_BID.
   * - ``bid_price``, ``ask_price``
     - Two-sided: bid price and ask price. One-sided: the price in the field of its side, and 0 in
       the other.
   * - ``instrument``, ``template_id``
     - The message's instrument and template number.
   * - ``early``
     - Set on line A's token when it is shown a cycle ahead (see Merge and latency).
   * - ``ctx``
     - The context that carried the message (CTX_LIVE_A, CTX_LIVE_B or CTX_BUF).
   * - ``epoch``, ``open``, ``channel``, ``replay``
     - From the part of the beat in which the deciding byte landed. ``open`` is cleared by a good
       verdict of the epoch while the token is held.
   * - ``stamp``
     - ``time_all_cycle`` in the cycle that beat was taken, less the three cycles of the receive
       MAC and the arbiter. For a live beat this is the count of cycle 0, the cycle in which the
       word was on the feed port.

A message whose instrument field value (all of its low 32 bits, not only the 10-bit instrument) is
NUM_INSTRUMENTS or more gives no token at all and is counted (BAD_INSTRUMENT). At 1,024 instruments
a field value of 0x400 is therefore BAD_INSTRUMENT, not instrument 0. So does a one-sided message
whose side byte equals neither code (BAD_SIDE). Both are judged in the beat where the deciding byte
lands, and the message is skipped by its length.

Size tokens
^^^^^^^^^^^

A message gives one size token, decided two cycles after the beat in which the last of its size
fields, its price fields, its instrument and type, and the side of a one-sided template has landed.
The size token carries the prices of the message's price token, so that the book can drop the sizes
of a quote whose prices the band check drops. It is therefore decided in the same cycle as the
price token or later, never earlier. A message that gives no price token for a bad instrument or
side gives no size token either.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Token field
     - Value
   * - ``bid_valid``, ``ask_valid``
     - Two-sided: both set. One-sided: the bit of its side.
   * - ``bid_size``, ``ask_size``
     - Two-sided: bid size and ask size. One-sided: the size in the field of its side, and 0 in
       the other.
   * - ``bid_price``, ``ask_price``
     - Equal to those of the price token: two-sided, both prices, and one-sided, the price in the
       field of its side and 0 in the other.
   * - ``instrument``
     - The message's instrument.
   * - ``epoch``, ``open``, ``channel``
     - From the part of the beat in which the size token's last field landed, with ``open`` cleared
       by a good verdict while the token is held, as for a price token.

A message whose sizes come before its prices gives its size token in the same cycle as its price
token. One whose last size comes after its prices gives it later. For example, take a two-sided
template with the bid price at message bytes 5 to 8, the sizes at 9 to 16 and the ask price at 24
to 31, and a message that starts in lane 0 of a live beat taken in cycle ``b``. Both sizes have
landed by the beat of cycle ``b + 2``, but the ask price lands in the beat of cycle ``b + 3``, so
the price token and the size token are both decided in cycle ``b + 5``.

We send one size token per message rather than one per size field. Two sizes of a two-sided message
can land in different beats, and at full rate on both lines two tokens per message would exceed the
one token a cycle of ``ext_book_size``, so the skid would grow without bound. One token per message
is at most one per 16 bytes of every context.

The size tokens of a cycle enter a skid of 16 entries in decision order: line A, line B, then the
buffer, the older message first within a context. The skid's output register takes one a cycle, so
a size token is shown on ``ext_book_size`` one cycle after it was decided at the earliest, and in
order after every earlier one. A size token dropped by a verdict while in the skid keeps its place
and leaves as an empty cycle.

Merge and latency
^^^^^^^^^^^^^^^^^

The merge follows the rules of Merge order in the interface specification. We keep one wait queue
per context, and a token counts as waiting from its decision until the end of the cycle in which it
is shown. In each cycle:

* A live context's token is live when its template qualifies and no token of its context is
  waiting, the one shown in this cycle included. A live token goes to the merge register and is
  shown in the next cycle, which is cycle 6 of the main path.
* When both live contexts have a live token, line A's token is shown at once from its field
  register with ``early`` set (cycle 5), and line B's goes to the merge register (cycle 6). The
  merge register is kept empty in the cycle before, so the early token never meets another one.
* Every other token waits, and the oldest waiting token is shown in each free cycle. Oldest means
  decided first, then line A, line B and the buffer in that order, and within a context the older
  message first.
* A cycle is kept when the cycle before it had ``book_ext_hold`` set and showed a token, from the
  merge register or line A's early path. A free cycle is a cycle that shows no live token and is
  not kept. In a cycle with the hold set that shows a token, the merge register takes a live token
  or nothing, so the queue heads stay where they are and every new token that is not live joins its
  queue. Live tokens, line A's early token included, keep their cycles.
* A cycle with the hold set that shows no token is the host's, because the book takes every such
  cycle. The merge register then works as in any other cycle, so the next cycle is free unless a
  live token takes it.

A template qualifies when its instrument, side and type fields end no later than its price (the
later price end for a two-sided template) and its price ends at message offset 15 or later. The
extractor works the bit out when the template is committed, and again for every template when
MSG_FIELDS is written, because the type offset is part of the rule. Two deciding bytes of one
context are then at least 16 bytes apart, so a live context decides at most one qualifying token
every two cycles and a qualifying token always meets an empty queue unless a non-qualifying
token of its own context is still waiting.

For a beat taken in cycle ``b`` whose deciding byte lands in it, the token is shown as follows.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Case
     - Token shown
   * - Qualifying template on a live context, nothing of its context waiting
     - ``b + 3``, or ``b + 2`` with ``early`` set when the other live context has a live token in
       the same cycle and this one is line A's.
   * - Template that does not qualify (instrument, side or type after the price, or a price
       ending before message offset 15)
     - Waits, shown in the first free cycle from ``b + 3`` on, after every older waiting token.
   * - Qualifying template behind a waiting token of its own context
     - Waits like the token ahead of it.
   * - Buffer context
     - Always waits. Tokens of one buffer beat take free cycles one after the other.

For example (review case DR-12), two 16-byte messages on line A with prices at 12 to 15 and 3 to 6
put both price ends in one live word. The first token is live and shown in ``b + 3``, and the second
waits and takes ``b + 4`` if no other live token is shown then.

In review case DR-18, line A carries M1 with its price at 8 to 15 and then M2 with its price at 4 to
7, and line B's qualifying price lands in the same cycle as M2's. M1 is live and on time. M2 and
line B's token are decided together, B's token is live and takes the next cycle, and M2 is shown
in the cycle after that, 4 cycles after its beat instead of 3. A qualifying message that follows M2
on line A has its price end at least 16 bytes after M2's, so M2 has been shown by the time it is
decided, and it is live and on time again.

The book raises ``book_ext_hold`` while a host access to its tables waits, and the access takes the
first cycle with the hold set that shows no token. For example, line B decides live tokens in cycles
5, 7 and 9, and line A decides a token of a template that does not qualify in cycle 6, which would
be shown in cycle 7. With ``book_ext_hold`` set in cycles 6 and 7, cycle 6 shows line B's token, so
cycle 7 is kept. Cycle 7 shows nothing and is the host's, line B's token is shown in cycle 8 as
before, and line A's token takes cycle 9. Cycle 8 is not kept, because cycle 7 showed no token, so
line A's token would have taken cycle 8 had line B not decided one in cycle 7. A host access
therefore costs the waiting tokens one cycle at most, the one it takes. An access that gives up
under the hold (book section, Host cycles) takes none, and the cycle it may cost is the kept cycle
after its last one with the hold set.

A free cycle is lost only when a token chosen for the merge register is dropped by a verdict in the
cycle it is chosen. The cycle then shows nothing.

Wait queues and backpressure
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each context has a wait queue of 8 tokens (WAIT_QUEUE_DEPTH), oldest first. A token dropped by a
verdict leaves its queue at once and takes no cycle. The skid holds 16 size tokens
(SIZE_SKID_DEPTH), not counting its output register.

``ext_arb_ready`` is high exactly when both of these hold at the start of the cycle:

* the buffer's wait queue holds at most ``8 - 2 - 2k`` tokens, where ``k`` is the number of buffer
  beats taken in the two cycles before (0 to 2), because each beat in the field stages and the beat
  taken now can add two tokens,
* the skid holds at most 4 size tokens (SIZE_READY_LIMIT).

Neither count includes the merge register or the skid's output register. The buffer's queue
therefore never overflows, and the skid takes at most 6 more buffer tokens after it passes the
limit.

The live contexts cannot be held back, so their queues and the skid rely on a count instead.
Messages are at least 16 bytes long, and the three contexts together carry at most 16 bytes a
cycle, so over any run of ``n`` cycles they decide at most ``n + 5`` tokens on either path, because
the bytes each context carries in those cycles touch fewer than two messages more than they can
fill. The skid shows a token in every cycle in which it holds one, and the hold does not touch it,
so its backlog stays at a few tokens, well below 16.

The price path shows a token in every cycle in which a token waits, except in a kept cycle (the
cycle that the merge register keeps free for an early token shows that token). Without holds, the
three wait queues therefore hold at most 6 tokens together. A kept cycle that shows no token while a
token waits is lost to the waiting tokens, and each such cycle can leave one more token queued until
the queues are empty again. We size the live queues for two of them: holds may take at most two
cycles from the waiting tokens between two cycles that start with all three queues empty. The
queues then hold at most 8 tokens together, and no live queue overflows. The buffer's queue does
not depend on this, because its ready rule counts every buffer beat in flight whatever the merge
shows.

A hold that lasts many cycles takes nothing from the waiting tokens by itself, because each kept
cycle that a live token takes would have gone to that token anyway. A long hold also needs both
live queues to be empty, because a live context with a token waiting has no live token, and one
live context alone shows a live token at most every other cycle, so the host gets its cycle within
two cycles. A host access therefore costs the waiting tokens at most one cycle, the one it takes
(or, when it gives up, the kept cycle after its hold), and only when the cycle before it showed a
token. The cycle after the host's is not kept, because
the host's shows no token.

The book keeps the limit with a budget of two lost cycles per stretch (book section, Host cycles).
It sees a stretch start at a cycle that shows no token, is not kept, and follows a cycle with an
empty bad mask. Such a cycle starts with all three queues empty, because any waiting token would
have been shown in it unless a verdict dropped it. A slot commit's table read and refresh can then
both lose a cycle in one stretch, and a further access waits, with the hold clear, for the next
stretch. The checker counts the cycles lost to holds between cycles that start with the queues
empty and fails when more than two are lost.

For example, line A carries 16-byte messages of a template that does not qualify and line B
16-byte messages of one that does, both at full rate, so line B's live tokens take every other cycle
and line A's tokens take the cycles in between. No cycle is left over. A host access in that traffic
shifts line A's tokens two cycles later and leaves one more of them queued until one of the lines
ends its datagram. Every further access before then would add one more, until line A's queue
overflowed, which is why the limit counts per stretch and not per access.

Verdicts
^^^^^^^^

Every token the extractor holds applies ``arb_all_verdict`` in the cycle it is shown: the beat as it
is taken, the window stage, the field registers, the wait queues, the input of the merge register
and the skid. A token with ``open`` set whose epoch is in the bad mask is dropped, and a good mask
clears its ``open``. A token already on ``ext_book_token`` or ``ext_book_size`` is the book's to
apply. The frame state itself does not look at verdicts, so messages are still cut and errors,
events and counters of a bad frame stand.

Errors and events
^^^^^^^^^^^^^^^^^

A length field below 16 ends the datagram: the message and the rest of the datagram are ignored
and EVT_MSG_SHORT is raised. This is judged in the beat where the length field lands, and that
message gives no token in that beat or later. A message that runs past the end of the payload,
because its length points past it or because the payload ends before its length field, ends the
datagram with EVT_MSG_OVERRUN. This is judged in the ``eof`` beat, where the message gives no
token. Tokens that a short or overrunning message gave in earlier beats stand. A payload shorter
than HEADER_LEN holds no message and raises nothing.

When a live frame's verdict is bad, the line arbiter sends the rest of its beats with ``keep`` all
zero, and a replay cut short by its verdict ends with one empty ``eof`` beat. A message that has
bytes in earlier beats but does not end there is then cut off, and it ends the datagram with
EVT_MSG_OVERRUN and counts in MSG_OVERRUN like a real overrun. Its ``data0`` holds the ``eof``
beat's offset plus one. The arbiter raises EVT_FRAME_BAD for the same frame, which tells the host
that the overrun came from the bad frame. A bad frame whose blanking starts on a message boundary
raises nothing.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Event field
     - EVT_MSG_SHORT (0x10) and EVT_MSG_OVERRUN (0x11)
   * - ``unit``
     - UNIT_EXTRACT (0x4)
   * - ``flags``
     - Bit 0: the datagram came from a replay.
   * - ``id``
     - Channel in bits [9:8], epoch in bits [1:0].
   * - ``aux``
     - Length field value in bits [31:16] (0 if it has not landed), payload offset of the message's
       first byte in bits [15:0].
   * - ``data0``
     - EVT_MSG_OVERRUN: payload length (offset of the last payload byte plus one) in bits [15:0].
       EVT_MSG_SHORT: 0.
   * - ``data1``
     - 0.

Each context holds one event record, loaded at the end of the cycle after the beat that shows the
error was taken, so an event can be shown 2 cycles after that beat. The record shown stays shown
until ``evt_ready`` takes it. Otherwise the lowest context with a record is shown, so two events of
one cycle leave one after the other. An event that finds its own context's record still waiting is
dropped and counted in EVT_DROPS, and ``evt_drop`` pulses once for every dropped event, one pulse a
cycle from the cycle after the drop. There is at most one event per datagram.

Register window
^^^^^^^^^^^^^^^

A template is written through its four staging words and committed whole by TPL_COMMIT, with its
parity. A message uses the template that matched when its type byte landed. A commit changes the
entry at the end of the cycle in which the unit takes it, so a message whose type lands later
sees the new entry. HEADER_LEN, SEQ_FIELD and MSG_FIELDS must not change while a datagram is on
any context of the merged stream. A read of a template with wrong parity answers with an error, and a template
with wrong parity never matches. The counters count from reset and wrap.

.. list-table:: Extractor window (0x4)
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - HEADER_LEN
     - RW
     - 0x00000000
     - Datagram header length in bytes, bits [7:0].
   * - 0x0004
     - SEQ_FIELD
     - RW
     - 0x00001400
     - Sequence field in the datagram header, sent to both MACs.
   * - 0x0008
     - MSG_FIELDS
     - RW
     - 0x00020300
     - Length and type fields of every message.
   * - 0x0010
     - TPL_STAGE0
     - RW
     - 0x00000000
     - Staging: template word 0 (codes and kind).
   * - 0x0014
     - TPL_STAGE1
     - RW
     - 0x00000000
     - Staging: template word 1 (instrument and side fields).
   * - 0x0018
     - TPL_STAGE2
     - RW
     - 0x00000000
     - Staging: template word 2 (price and size, or bid price and bid size).
   * - 0x001C
     - TPL_STAGE3
     - RW
     - 0x00000000
     - Staging: template word 3 (ask price and ask size).
   * - 0x0020
     - TPL_COMMIT
     - WO
     - 0x00000000
     - Writes the staged template and its parity to entry bits [3:0].
   * - 0x0040
     - TOKENS
     - RO
     - 0x00000000
     - Price tokens shown on ``ext_book_token``.
   * - 0x0044
     - UNKNOWN_TYPE
     - RO
     - 0x00000000
     - Messages whose type matched no template.
   * - 0x0048
     - BAD_INSTRUMENT
     - RO
     - 0x00000000
     - Messages dropped for their instrument field value (see Price tokens).
   * - 0x004C
     - BAD_SIDE
     - RO
     - 0x00000000
     - One-sided messages whose side byte is neither code.
   * - 0x0050
     - MSG_SHORT
     - RO
     - 0x00000000
     - Datagrams ended by a short length field.
   * - 0x0054
     - MSG_OVERRUN
     - RO
     - 0x00000000
     - Datagrams ended by an overrunning message.
   * - 0x0058
     - EVT_DROPS
     - RO
     - 0x00000000
     - Events dropped because their context's record was still waiting.
   * - 0x005C
     - SIZE_TOKENS
     - RO
     - 0x00000000
     - Size tokens shown on ``ext_book_size``.
   * - 0x0060
     - WAITED_TOKENS
     - RO
     - 0x00000000
     - Price tokens that were not live when decided, buffer tokens included.
   * - 0x0100
     - TPL_WORD0
     - RO
     - 0x00000000
     - Committed template word 0, laid out as TPL_STAGE0. 16 entries, stride 0x10.
   * - 0x0104
     - TPL_WORD1
     - RO
     - 0x00000000
     - Committed template word 1, laid out as TPL_STAGE1. 16 entries, stride 0x10.
   * - 0x0108
     - TPL_WORD2
     - RO
     - 0x00000000
     - Committed template word 2, laid out as TPL_STAGE2. 16 entries, stride 0x10.
   * - 0x010C
     - TPL_WORD3
     - RO
     - 0x00000000
     - Committed template word 3, laid out as TPL_STAGE3. 16 entries, stride 0x10.

.. list-table:: SEQ_FIELD fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 7:0
     - OFFSET
     - Offset of the sequence field in the UDP payload.
   * - 11:8
     - WIDTH
     - Width in bytes, 1 to 8.
   * - 12
     - BIG_ENDIAN
     - 1 for big-endian, 0 for little-endian.

.. list-table:: MSG_FIELDS fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 3:0
     - LEN_OFFSET
     - Offset of the length field in the message.
   * - 8
     - LEN_WIDE
     - 1 for a two-byte length field, 0 for one byte.
   * - 9
     - LEN_BIG_ENDIAN
     - Byte order of a two-byte length field, 1 for big-endian.
   * - 21:16
     - TYPE_OFFSET
     - Offset of the type byte in the message.

.. list-table:: HEADER_LEN fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 7:0
     - LENGTH
     - Bytes of datagram header before the first message.

.. list-table:: TPL_COMMIT fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 3:0
     - ENTRY
     - Template to write.

.. list-table:: TPL_STAGE0 fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 7:0
     - TYPE_CODE
     - Type byte value that selects the template.
   * - 15:8
     - BID_CODE
     - Side byte value for a bid (one-sided).
   * - 23:16
     - ASK_CODE
     - Side byte value for an ask (one-sided).
   * - 30
     - TWO_SIDED
     - 1 for a two-sided template.
   * - 31
     - VALID
     - The template takes part in matching.

.. list-table:: TPL_STAGE1 fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 15:0
     - INSTRUMENT
     - Instrument field descriptor.
   * - 31:16
     - SIDE
     - Side field descriptor (one-sided). Its width is always 1.

.. list-table:: TPL_STAGE2 fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 15:0
     - PRICE1
     - Price (one-sided) or bid price descriptor.
   * - 31:16
     - SIZE1
     - Size (one-sided) or bid size descriptor.

.. list-table:: TPL_STAGE3 fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 15:0
     - PRICE2
     - Ask price descriptor (two-sided).
   * - 31:16
     - SIZE2
     - Ask size descriptor (two-sided).

Each field descriptor holds the offset in bits [7:0], the width in bits [11:8] and the byte order
in bit 12 (1 for big-endian). Bits [15:13] are ignored.
