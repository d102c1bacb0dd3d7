Known issues
============

Each line is a feature not yet built, a target not yet met or measured, a listed failing test, or a
weakness found by reasoning, with its reason. A release has none of the first kind and no known data
corruption or hang.

Features not yet built
----------------------

- The ``coverage``, ``formal`` and ``pnr`` targets and the equivalence check of a routed netlist do
  not exist yet, because every unit first had to run at the top level.
- Both feed lines are not yet carried at once. The merged stream holds one open frame, so the three
  frame contexts, the epoch pool with good and bad verdict masks, the dependency masks and pair
  versions, the size-only write path into the book (review DR-17), the qualifying rule of a price
  end at message offset 15 or later (DR-18) and the start of the oldest ready order with the IPv4
  ID and snd_nxt assigned at start (DR-20) are not built. The Murphi models of that design run
  under ``make model``.

Targets not yet met or measured
-------------------------------

- Timing at 2.56 ns is not met for the full-size block (``make synth``, figure in the README).
  After two rounds of fixes in the risk gate, the book's host window, the line arbiter's gap
  declaration and the lanes' channel status, the worst paths are the book's host read-back of a
  row's flags (a select of one of 1,024 flop rows, -620 ps), the lanes' same-side queue sums
  (-575 ps) and, by the layout estimate, the risk gate's pass-to-result path (2,799 ps). The risk
  gate alone meets 2.56 ns with +213 ps.

- A winner whose first copy arrives while the other line's frame is live on the merged stream waits
  for that frame, so its orders can start up to one frame time after cycle 26 with the order port
  idle (review DR-15 and R-6). The fix is the design with both lines live, listed above.
- Unit synthesis left the line arbiter about 0.14 ns short, and the pair lane's result varied by up
  to 0.4 ns between runs of nearly the same RTL.
- The sequence field must end within the first two payload words for the arbiter's one-cycle figure.
  A later field sends the winner through the replay buffer.

Weaknesses found by reasoning
-----------------------------

- A feed frame padded past 64 bytes (a tagged frame padded to 68, say) is judged at byte 64 and
  fails. Feed datagrams are long enough that they are never padded.
- A frame with more than 2,048 payload bytes is cut off in the replay buffer and counted as a bad
  copy.
- A parity error in the risk gate's slot table stops every pair until the book copies the row again
  and the host clears PARITY_FAULT, because a bad slot row cannot name its pairs.
- A parity error over an instrument entry's channel, session or slots in the book drops the
  instrument's tokens, and the lanes cannot be told which pairs to inhibit, so they keep its last
  prices until the host commits the entry again.
- An order pushed by the risk gate and cleared by a bad verdict before it reaches the queue is still
  counted against the buckets and the queue space for up to two cycles. The error is on the safe
  side.
- A bucket's level counts the tokens that queued orders have promised, so a bucket at its depth
  with orders queued does not refill until they are sent. Bucket levels and refill counters carry
  no parity, only the pair table rows and the global settings do.
- The refresh of a slot commit waits for a cycle without a token, and a run of tokens has no bound,
  so neither has the answer to the host's write.
- A host that commits a slot on a new instrument before clearing it on the old one leaves that pair
  marked until the new instrument is committed again.
- The lane's exact cooldown compare relies on every update that writes a deadline also clearing the
  armed flag. No assertion checks this yet.
- PAIR_STATUS has no bit that shows a leg's remap mark.
- A lane keeps one speculative mirror slot per pair row and one speculative trigger state per pair,
  and applies every verdict to them whatever its epoch. This holds while the merged stream carries
  one open frame, and it must change with both lines live.
- A quote dropped by the band check still writes its sizes when the size field lands in a later beat
  than the price, because size-only tokens are not band-checked.
- TIME_ERR_STALE can count a marking a few cycles late, because the line arbiter reports
  simultaneous stale markings one a cycle.
- Lint is run at the default sizes and at the proof sizes named in the requirements (4 instruments,
  2 pairs, 2 sessions, 2 replay frames). At two lanes or two channels the arbiter and the book still
  give width warnings.

Verification gaps
-----------------

- Line and branch coverage is not measured yet.
- The line arbiter was split into three files without a change of behaviour. Its unit and top-level
  tests and its mutants pass, but a bounded equivalence check against the unsplit version ran out of
  memory, and its unit synthesis was not repeated after the split.
- The base reference model, which the earlier top-level cases use, does not squash the action of a
  message whose frame turns bad before the gate, raises no EVT_REPLAY for a winner that finds the
  merged stream busy, and closes a replay of an already good frame at once. The flow and risk
  models, which derive from it, have the first of these right, and the flow model all of them.
- In ``top_risk_dr21`` the variant with the sell cut by a bad FCS carries the buy in the same frame,
  so the buy is squashed with it and that variant does not exercise the queued-sell rule. The other
  two variants do.
- No top-level test races a host adjust against passing orders (review DR-8), and no test checks
  the data words of EVT_PENDING_TIMEOUT.
- No test covers the EVT_MSG_OVERRUN that a bad live frame raises for the bytes the line arbiter
  blanks after its verdict.
- A bad verdict that arrives while the last beat of a good replay still waits for the extractor is
  broadcast at once, and that beat is taken after it. No test covers this case.
- The lanes treat a channel's gap status as an inhibit in every cycle, so a short glitch of that
  status would drop triggers silently. No assertion guards it yet.

Open questions of the specification
-----------------------------------

The ORDER_SENT flag of a send before the verdict, MSG_OVERRUN for blanked bytes, a pending timeout
of 0, the start after a cancelled order and the collar's centre are now settled in the order
builder, extractor and pair lane sections. These remain:

- The end of a replay that catches up with its writer is bounded only from below, so whether the
  next winner of that channel goes live or is replayed is not specified. The flow model accepts
  either for a winner landing within 64 cycles of such a replay's verdict.
- The lane section does not say that a lead-leg action's leg B order carries the pair's leg B
  quantity, which EVT_RISK_FAIL reports in data1.
- The lane section says both that a message meeting a parity error in a limit entry does not act
  and that its pre-check reports the inhibit bit.
- The risk gate section does not give the bit positions of the fail reasons, which only the time
  and statistics section lists.
