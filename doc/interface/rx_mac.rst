Feed receive MAC and parser
~~~~~~~~~~~~~~~~~~~~~~~~~~~

There is one receive MAC per feed line (``tbt_rx_mac``, parameter ``LINE`` 0 for A and 1 for B).
It takes the XGMII-style words of its line, finds the frames, parses Ethernet II, an optional
802.1Q tag, IPv4 and UDP, and matches each frame against its channel table. A matched frame's words
are passed on to the line arbiter exactly as received, with the UDP payload lanes and the payload
offset marked, and the frame gets one verdict. Nothing is realigned or stored. The unit takes two
cycles on the main path: a word on the port in cycle ``c`` is on ``mac_arb_beat`` in cycle ``c+2``.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 6 68

   * - Port
     - Dir
     - Meaning
   * - ``feed_rxd[63:0]``, ``feed_rxc[7:0]``
     - in
     - One receive word a cycle. Lane ``i`` is ``rxd[8i+7:8i]``, and ``rxc[i]`` marks it as a
       control character.
   * - ``ext_mac_seq_cfg``
     - in
     - Where the datagram header holds the sequence number (``tbt_seq_cfg_t``), from the
       extractor's SEQ_FIELD register.
   * - ``mac_arb_beat``
     - out
     - One word of a matched frame (``tbt_rx_beat_t``), registered.
   * - ``mac_arb_seq``
     - out
     - The frame's sequence number (``tbt_rx_seq_t``), in the cycle of the beat that holds its last
       byte.
   * - ``mac_arb_verdict``
     - out
     - The frame's verdict (``tbt_rx_verdict_t``), one cycle after the frame's verdict word (see
       Verdict).
   * - ``mac_arb_frame_start``
     - out
     - High with the first beat of every matched frame (the beat with ``sof``).
   * - ``host_req``, ``host_rsp``
     - in, out
     - Host window WIN_RX_A or WIN_RX_B, answered one cycle after the request is first seen.

Framing
^^^^^^^

A frame starts with /S/ (control ``0xFB``) in lane 0 or lane 4 of a word that begins outside a
frame. A 25GBASE-R sender aligns starts to 4 bytes, so lane-4 starts are normal at full rate. Six
preamble bytes (``0x55``) and the SFD (``0xD5``) must follow as data. With a lane-4 start they run
on into lanes 0 to 3 of the next word. Frame byte 0 (the first byte of the destination address) is
then in lane 0 or lane 4 of the word after the start word.

The frame ends at the first control character other than /E/ (``0xFE``). This is normally /T/
(``0xFD``) and may be in any lane, lane 0 of a new word included. The frame length ``L`` counts
every byte from frame byte 0 up to that character, FCS included. A /E/ inside the frame counts as
one frame byte (its data value ``0xFE``) and makes the frame bad. We call the word that holds the
ending character the end word. When /T/ is in lane 0, the end word holds no frame byte.

The following are ignored and counted as framing errors (IGNORED_FRAMING): a word outside a frame
with /S/ in lane 1, 2, 3, 5, 6 or 7, and a start whose preamble or SFD is wrong or contains a control
character. An ignored frame produces no beat and no verdict. Its bytes are not looked at until the
next valid start, and a /T/ outside a frame is ignored. A start in a word that ends a frame is not
seen, since a 25GBASE-R block never holds both.

Parsing and channel match
^^^^^^^^^^^^^^^^^^^^^^^^^

Frame bytes 12 and 13 hold the EtherType. If it is ``0x8100`` the frame is tagged, bytes 16 and 17
hold the inner EtherType and the IPv4 header starts at byte 18, otherwise at byte 14. We write
``ip`` for that start. IHL values below 5 are taken as 5 to find the UDP header at
``udp = ip + 4*IHL`` and the UDP payload at ``payload = udp + 8``.

For the channel match and the verdict a header field counts as present only if all its bytes are
in words before the verdict word (defined under Verdict). The verdict is formed from the port word,
the registered parse state and the word in the parse stage, so a field in the verdict word itself
is missing. This only matters for frames whose FCS follows a few bytes after the field. A frame
whose UDP length is in the verdict word, for example, is a runt.

The frame matches channel ``k`` when the (inner) EtherType is ``0x0800``, the IPv4 protocol is 17 and the
IPv4 destination address and UDP destination port equal those of channel table entry ``k``. The
lowest matching valid entry wins. The match is decided in the word that brings the last byte of the
UDP destination port, so a frame whose port is not present never matches. A frame that does not
match is ignored and counted (IGNORED_CHANNEL): no beats, no sequence number, no verdict. This
covers other EtherTypes, other protocols and frames too short to hold the port. An entry whose
parity is wrong never matches.

Beats
^^^^^

A matched frame's beats run from its first payload word to its last. Each beat is one port word,
two cycles later, with these fields:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Field
     - Value
   * - ``data``
     - The port word as received, control lanes included.
   * - ``keep[i]``
     - Lane ``i`` holds a UDP payload byte. That is a frame byte before the ending character with
       index in ``[payload, payload + n)``, where ``n`` is the UDP length minus 8 (0 if the UDP
       length is below 8 or has not arrived). Here the UDP length counts from the word that
       brings it.
   * - ``offset``
     - UDP payload offset of lane 0, ``(index of lane 0) - payload`` modulo 2^16. In the first beat
       it is negative (``0xFFFA`` or ``0xFFFE``, since the payload always starts in lane 2 or 6).
       Every later beat adds 8.
   * - ``sof``
     - First beat of the frame.
   * - ``eof``
     - Last beat: the word with the last payload byte, or the end word if the frame ends first.
   * - ``channel``
     - The matched channel.

Only the first ``J`` frame bytes are looked at, where ``J`` is the judged length defined under
Verdict. In the table above, "before the ending character" therefore means "below ``J``", and the
end word is the verdict word. Bytes that a frame carries past its predicted end are never sent.

The first beat is the first word with a ``keep`` lane. A matched frame without a payload byte (a
UDP length of 8 or less) still sends exactly one beat: its verdict word, with ``sof`` and ``eof``
set and ``keep`` zero. Words after the ``eof`` beat (padding and FCS) are not sent. In a frame that
is cut short, every frame byte past ``payload`` counts as payload, its FCS bytes included. Its
verdict is bad.

A frame that ends before its UDP payload or before the end of its sequence field is a runt. What
it sends depends on how far it got. If its UDP destination port is not present it is not matched
and sends nothing (IGNORED_CHANNEL). Otherwise it sends its payload beats up to the verdict word, or
the single empty beat above, no sequence number, and a bad verdict with ``runt`` set.

Every matched frame therefore sends one ``sof`` beat, one ``eof`` beat (possibly the same one),
consecutive beats in between, and one verdict. The verdict comes before the ``eof`` beat when the
last payload byte is in the verdict word.

Sequence number
^^^^^^^^^^^^^^^

``ext_mac_seq_cfg`` gives the sequence field's offset in the UDP payload, its width (1 to 8 bytes;
0 is taken as 1 and values above 8 as 8) and its byte order. ``mac_arb_seq`` is valid in the cycle
of the beat that holds the field's last byte, provided that byte is a payload byte (``keep`` set).
It carries the channel and the low 32 bits of the field: for a big-endian field the last four
bytes, for a little-endian field the first four. A frame whose payload ends before the field has no
sequence number, and its verdict says runt. The configuration is read as the bytes arrive and must
not change while a frame is received.

Verdict
^^^^^^^

We do not wait for the end character to judge a frame. Once IPv4 bytes 0 to 9 are in, the unit
predicts the frame length from the IPv4 total length ``T``:

``P = max(64, ip + T + 4)``

that is the Ethernet header (14 bytes, or 18 with the tag), the IPv4 datagram and the FCS, with a
short frame padded to 64 bytes. A frame of exactly ``P`` bytes has its last FCS byte at index
``P-1``. The verdict word and the judged length ``J`` are then:

.. list-table::
   :header-rows: 1
   :widths: 28 32 40

   * - Frame
     - Verdict word
     - Judged length ``J``
   * - ``L >= P``
     - The word holding frame byte ``P-1``
     - ``P``
   * - ``L < P``, or no prediction
     - The end word
     - ``L``

The verdict is formed in the cycle the verdict word is on the port and registered once, so
``mac_arb_verdict`` is valid in the next cycle. For a frame of exactly ``P`` bytes the verdict word
holds the last FCS byte, so the verdict is in F+1 whatever lane /T/ lands in, lane 0 of the next
word included. A frame that ends before ``P`` is cut short and always bad. Its verdict follows its
end word, which is F+1 when the end character is in lanes 1 to 7 and F+2 when it is in lane 0. A
frame without a prediction ends at or before IPv4 byte 9, so it is cut short too. The prediction
is made from these byte positions whatever the EtherType, but a frame that is not IPv4 and UDP is
never matched and gets no verdict.

The prediction is taken from IPv4 bytes 0 to 9, which end at frame byte 27 at the latest, and
``P-1`` is at least 63, so it is always ready before the verdict word reaches the port. A tagged
frame that starts in lane 0 is the tightest case, with no cycle to spare. The CRC is folded word by
word, and for each of the eight possible tail lengths of the next word a target is prepared one
cycle ahead. In the verdict word only the tail bytes below ``J`` are folded and compared with their
target.

A frame that goes on past ``P`` keeps the verdict it got at ``P``. That verdict covers every byte
the IPv4 header claims, and a frame that really carries more bytes fails the CRC at ``P`` except
with probability 2^-32. Its remaining bytes, up to and including its end character, are not sent
and do not change the verdict. LENGTH_MISMATCH counts it when its end character is not at index
``P``, and LATE_ERROR counts it when those bytes hold a /E/ or it ends with a control character
other than /T/. Both count only frames that got a verdict.

For example, an untagged frame starting in lane 0 with ``T = 50`` has ``P = 68``. Byte 67 is in
lane 3 of the word with frame index 64, and the verdict follows that word, whether /T/ comes in
lane 4 of the same word or later. With ``T = 46`` we get ``P = 64``, the FCS fills the word with
index 56, /T/ is in lane 0 of the next word, and the verdict still follows the word with index 56.

``good`` is set when no reason bit is set. The reason bits, numbered as EVT_FRAME_BAD's aux
[7:0] and the verdict's ``reason`` carry them, are:

.. list-table::
   :header-rows: 1
   :widths: 6 16 78

   * - Bit
     - Reason
     - Set when
   * - 7
     - ``fcs``
     - The CRC-32 of frame bytes ``0`` to ``J-5`` differs from bytes ``J-4`` to ``J-1``
       (little-endian), the IEEE 802.3 FCS.
   * - 6
     - ``xgmii_error``
     - A /E/ is among frame bytes ``0`` to ``J-1``, or a frame cut short (``L < P``) ends with a
       control character other than /T/. A control character in the preamble makes the start a
       framing error instead.
   * - 5
     - ``ip_checksum``
     - The whole IPv4 header (``4*IHL`` bytes, IHL taken as at least 5) is present and its
       ones'-complement sum is not ``0xFFFF``.
   * - 4
     - ``ip_header``
     - IPv4 bytes 0 to 9 are present and the version is not 4, IHL is below 5, MF is set, the
       fragment offset is not 0, or the total length is below ``4*IHL + 8``.
   * - 3
     - ``udp_length``
     - The UDP length is present and differs from the IPv4 total length minus ``4*IHL``
       (modulo 2^16).
   * - 2
     - ``runt``
     - ``J`` is below 64, or the sequence field is not complete. It is complete when the UDP
       length is present, the UDP payload (``length - 8``) covers ``offset + width`` bytes, and
       ``J >= payload + offset + width + 4``.
   * - 1
     - ``oversize``
     - ``J`` is above MAX_FRAME_LEN.
   * - 0
     - ``truncated``
     - IPv4 bytes 0 to 9 are not present, or ``J < ip + total length + 4``. Ethernet padding
       after the IPv4 datagram is allowed.

The UDP checksum is not checked, since it is optional for IPv4. A frame with a bad verdict has
already delivered its beats (cut-through). The verdict tells the rest of the block to roll back.
For example, a tagged frame with a 20-byte IPv4 header starting in lane 4 has its payload from frame
byte 46, in lane 2 of the seventh word after the start word, and its first beat has offset ``0xFFFE``.

Register window
^^^^^^^^^^^^^^^

A channel entry is written through two staging registers and committed whole by CHAN_COMMIT, with
its parity. The entry changes at the end of the cycle in which the unit takes the commit. A frame
whose UDP destination port is parsed in that cycle or earlier is matched against the old entry, and
a frame already matched keeps its channel. The counters count from reset and wrap. A frame with
several reasons counts once in FRAMES_BAD and once under each reason.

.. list-table:: Receive MAC window (0x1 for line A, 0x2 for line B)
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - CHAN_STAGE_ADDR
     - RW
     - 0x00000000
     - Staging: IPv4 destination address, first byte on the wire in bits [31:24].
   * - 0x0004
     - CHAN_STAGE_PORT
     - RW
     - 0x00000000
     - Staging: UDP destination port in bits [15:0], valid in bit 16.
   * - 0x0008
     - CHAN_COMMIT
     - WO
     - 0x00000000
     - Writes the staged entry and its parity to entry bits [1:0].
   * - 0x000C
     - MAX_FRAME_LEN
     - RW
     - 0x000005F2
     - Longest good frame in bytes, FCS included, bits [15:0].
   * - 0x0020
     - CHAN_ADDR
     - RO
     - 0x00000000
     - Entry's IPv4 destination address. 4 entries, stride 0x8.
   * - 0x0024
     - CHAN_PORT
     - RO
     - 0x00000000
     - Entry's UDP destination port in bits [15:0], valid in bit 16. 4 entries, stride 0x8.
   * - 0x0100
     - FRAMES_GOOD
     - RO
     - 0x00000000
     - Matched frames with a good verdict.
   * - 0x0104
     - FRAMES_BAD
     - RO
     - 0x00000000
     - Matched frames with a bad verdict.
   * - 0x0108
     - IGNORED_FRAMING
     - RO
     - 0x00000000
     - Starts outside lanes 0 and 4, and starts with a bad preamble or SFD.
   * - 0x010C
     - IGNORED_CHANNEL
     - RO
     - 0x00000000
     - Frames that matched no channel.
   * - 0x0110
     - BAD_FCS
     - RO
     - 0x00000000
     - Verdicts with ``fcs`` set.
   * - 0x0114
     - BAD_XGMII
     - RO
     - 0x00000000
     - Verdicts with ``xgmii_error`` set.
   * - 0x0118
     - BAD_IP_CHECKSUM
     - RO
     - 0x00000000
     - Verdicts with ``ip_checksum`` set.
   * - 0x011C
     - BAD_IP_HEADER
     - RO
     - 0x00000000
     - Verdicts with ``ip_header`` set.
   * - 0x0120
     - BAD_UDP_LENGTH
     - RO
     - 0x00000000
     - Verdicts with ``udp_length`` set.
   * - 0x0124
     - BAD_RUNT
     - RO
     - 0x00000000
     - Verdicts with ``runt`` set.
   * - 0x0128
     - BAD_OVERSIZE
     - RO
     - 0x00000000
     - Verdicts with ``oversize`` set.
   * - 0x012C
     - BAD_TRUNCATED
     - RO
     - 0x00000000
     - Verdicts with ``truncated`` set.
   * - 0x0130
     - LENGTH_MISMATCH
     - RO
     - 0x00000000
     - Frames judged at their predicted end whose end character is not at index ``P``.
   * - 0x0134
     - LATE_ERROR
     - RO
     - 0x00000000
     - Frames judged at their predicted end with a /E/ after it, or ended by a control character
       other than /T/.

.. list-table:: CHAN_STAGE_PORT fields (CHAN_PORT has the same layout)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 15:0
     - PORT
     - UDP destination port.
   * - 16
     - VALID
     - The entry takes part in matching.

.. list-table:: CHAN_COMMIT fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 1:0
     - ENTRY
     - Channel table entry to write.

The unit raises no events. Frame errors reach the host through these counters and through the
verdict, which the line arbiter reports.

Reset and timing
^^^^^^^^^^^^^^^^

Reset clears the frame state, the channel table (every entry invalid) and the counters. A frame that
is on the port when reset is released is ignored up to the next start. The verdict path runs from
the feed pins through the tail CRC to the verdict register in one cycle, so the feed inputs must
arrive early in the cycle (Top-level ports). The tail of the verdict word comes from a register set
a cycle ahead from the prediction, so only a frame cut short decodes its tail from the port.
