Message extractor
~~~~~~~~~~~~~~~~~

The extractor (``tbt_msg_extract``) reads the merged stream from the line arbiter, up to 16 bytes a
cycle, cuts each UDP payload into the datagram header and its messages, and sends the book one
token per message as soon as the message's deciding price has landed. Beats are never realigned
upstream, so the extractor works byte by byte from each beat's ``keep`` and ``offset``. A beat taken
in cycle 3 gives its token on ``ext_book_token`` in cycle 5 when nothing is queued ahead of it.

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
     - Merged stream (``tbt_mrg_beat_t``). Live beats carry up to 8 bytes in lanes 0 to 7, replay
       beats up to 16. A beat is taken in a cycle where ``valid`` and ``ext_arb_ready`` are both
       high, and must be held while it is refused.
   * - ``ext_arb_ready``
     - out
     - Depends only on the queue occupancy, never on ``valid``. Low only while the token queue
       could overflow (see below).
   * - ``ext_book_token``
     - out
     - One message token (``tbt_msg_token_t``), registered, valid for one cycle. The book has no
       ready.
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
     - Host window WIN_EXTRACT.

Datagrams and messages
^^^^^^^^^^^^^^^^^^^^^^

A beat with ``sof`` starts a datagram, and the beat with ``eof`` ends it. Only ``keep`` lanes are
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
a big-endian field, the first four of a little-endian one. The instrument is the low 10 bits of its
value.

For example, a template with price at offset 12, width 6, big-endian, reads message bytes 14 to 17
as the value, byte 14 being the most significant.

Tokens
^^^^^^

A field lands in the beat that holds its last byte. The deciding byte of a message is the latest
last byte among its type, instrument and prices, and for a one-sided template also its side. In the
beat where the deciding byte lands the message gives its price token. A size that landed in the same
beat or earlier rides in the price token with its valid bit set. A size that lands in a later beat
gives a size-only token in that beat, with the valid bit of every size landing there.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Token field
     - Value
   * - ``kind``
     - TOK_ONE_SIDED or TOK_TWO_SIDED for a price token, TOK_SIZE_ONLY for a size-only token.
   * - ``side``
     - One-sided: SIDE_BID when the side byte equals the bid code, otherwise SIDE_ASK. Two-sided:
       SIDE_BID.
   * - ``bid_price``, ``ask_price``
     - Two-sided: bid price and ask price. One-sided: the price in the field of its side, and 0 in
       the other. A size-only token repeats the prices of its price token.
   * - ``bid_size``, ``ask_size``
     - The size fields, in the same places as the prices. A size is meaningful only with its valid
       bit.
   * - ``bid_size_valid``, ``ask_size_valid``
     - Set for each size the token carries.
   * - ``instrument``, ``template_id``
     - The message's instrument and template number.
   * - ``epoch``, ``channel``, ``replay``
     - From the beat in which the token was decided.
   * - ``stamp``
     - ``time_all_cycle`` in the cycle that beat was taken, less the three cycles of the receive
       MAC and the arbiter. For a live beat this is the count of cycle 0, the cycle in which the
       word was on the feed port.

A message whose instrument value is NUM_INSTRUMENTS or more gives no token at all and is counted
(BAD_INSTRUMENT). So does a one-sided message whose side byte equals neither code (BAD_SIDE). Both
are judged in the beat where the deciding byte lands, and the message is skipped by its length.

Latency and the token queue
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A beat taken in cycle ``b`` decides its tokens in cycle ``b+1``. At most one token a cycle goes to
the book. When two messages decide tokens in the same beat, the older message goes first. Tokens
wait in an 8-entry queue behind the output register, never lost, so a token shows in cycle
``max(b + 2, t + 1)``, where ``t`` is the cycle of the token before it.

The main-path figure of 2 cycles therefore holds for templates whose instrument, side and type end
no later than the price, and whose price ends at message offset 7 or later. Then two deciding bytes
are at least 8 bytes apart and never share a live beat. Other templates are still processed:

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Case
     - Token leaves
   * - Instrument, side or type ends after the price
     - 2 cycles after the beat with the latest of them, which is later than the price's beat
       when they are in different beats.
   * - Price ends before message offset 7, and a second deciding byte lands in the same live
       beat (DR-12: two 16-byte messages with prices at offsets 12 to 15 and 3 to 6)
     - The first token 2 cycles after the beat and the second 3 cycles after it.
   * - Replay beats (16 bytes) with two tokens in one beat
     - The same: 2 and 3 cycles.
   * - Tokens still queued from earlier beats
     - One cycle after the token ahead of it.

``ext_arb_ready`` is low in a cycle exactly when more than four tokens are waiting in the queue (not
counting the output register). The beat taken in a cycle and the beat being decided can each add
two tokens, so the queue never overflows. Size-only tokens need queue space too, so a stream of
16-byte messages whose sizes land after the price can hold the merged stream.

Errors and events
^^^^^^^^^^^^^^^^^

A length field below 16 ends the datagram: the message and the rest of the datagram are ignored
and EVT_MSG_SHORT is raised. This is judged in the beat where the length field lands, and that
message gives no token in that beat or later. A message that runs past the end of the payload,
because its length points past it or because the payload ends before its length field, ends the
datagram with EVT_MSG_OVERRUN. This is judged in the ``eof`` beat, where the message gives no
token. Tokens that a short or overrunning message gave in earlier beats stand, because the book
cannot take them back. A payload shorter than HEADER_LEN holds no message and raises nothing.

The extractor does not see verdicts, so a bad frame is judged like any other. When a live frame's
verdict is bad, the line arbiter sends the rest of its beats with ``keep`` all zero, and a replay
cut short by its verdict ends with one empty ``eof`` beat. A message that has bytes in earlier beats
but does not end there is then cut off, and it ends the datagram with EVT_MSG_OVERRUN and counts in
MSG_OVERRUN like a real overrun. Its ``data0`` holds the ``eof`` beat's offset plus one. The
arbiter raises EVT_FRAME_BAD for the same frame on the same channel, which tells the host that the
overrun came from the bad frame. A bad frame whose blanking starts on a message boundary raises
nothing.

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
     - Channel in bits [9:8], epoch in bits [7:0].
   * - ``aux``
     - Length field value in bits [31:16] (0 if it has not landed), payload offset of the message's
       first byte in bits [15:0].
   * - ``data0``
     - EVT_MSG_OVERRUN: payload length (offset of the last payload byte plus one) in bits [15:0].
       EVT_MSG_SHORT: 0.
   * - ``data1``
     - 0.

The event leaves 2 cycles after the beat that shows the error is taken. The extractor holds one
event record. An event that finds it still waiting for ``evt_ready`` is dropped, ``evt_drop``
pulses for one cycle and EVT_DROPS counts it. There is at most one event per datagram.

Register window
^^^^^^^^^^^^^^^

A template is written through its four staging words and committed whole by TPL_COMMIT, with its
parity. A message uses the template that matched when its type byte landed. A commit changes the
entry at the end of the cycle in which the unit takes it, so a message whose type lands later
sees the new entry. HEADER_LEN, SEQ_FIELD and MSG_FIELDS must not change while a datagram is on
the merged stream. A read of a template with wrong parity answers with an error, and a template
with wrong parity never matches. Writes to read-only registers are ignored. Any offset not listed
answers with an error. The counters count from reset and wrap.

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
     - Writes the staged template and its parity to entry bits [3:0]. Reads as 0.
   * - 0x0040
     - TOKENS
     - RO
     - 0x00000000
     - Tokens sent to the book, size-only tokens included.
   * - 0x0044
     - UNKNOWN_TYPE
     - RO
     - 0x00000000
     - Messages whose type matched no template.
   * - 0x0048
     - BAD_INSTRUMENT
     - RO
     - 0x00000000
     - Messages with an instrument value of NUM_INSTRUMENTS or more.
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
     - Events dropped because the previous one was still waiting.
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
