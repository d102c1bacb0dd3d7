Known issues
============

Each line is a feature not yet built, a target not yet met or measured, a listed failing test, or a
weakness found by reasoning, with its reason. A release has none of the first kind and no known data
corruption or hang.

Features not yet built
----------------------

- The ``coverage``, ``formal`` and ``pnr`` targets and the equivalence check of a routed netlist do
  not exist yet, because every unit first had to run at the top level.
- A pair whose leg the host moves to another instrument is not inhibited until its position mirror,
  limits and prices have been copied for the new instrument. The host must disable the pair while
  it remaps a slot (see the book and risk gate sections).
- Token buckets are charged when an action passes risk, not when its order's FCS leaves, and an
  aborted order gets no refund. All pairs share one bucket depth and one period.
- The risk gate keeps its own copy of the instruments' pair slots, so the host writes each slot to
  the book and to the risk gate.
- Error counters are kept in the window of the unit that detects the error, not in the time and
  statistics unit.

Targets not yet met or measured
-------------------------------

- Timing at 2.56 ns is not met for the full-size block (``make synth``, figure in the README).
- Throughput with both lines at full rate and one frame in 100 failing FCS is measured at the line
  arbiter only, not yet through the whole block.

- A winner whose first copy arrives while the other line's frame is live on the merged stream waits
  for that frame, so its orders can start up to one frame time after cycle 26 with the order port
  idle. Carrying both lines on the merged stream needs speculative state per line in the book, the
  lanes and the risk gate.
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
- A parity error in the risk gate's position table fails every action until the host clears it.
- Cooldown and pending timeout end through a scan of one row a cycle, so either can end up to 64
  cycles late.
- Lint is run at the default sizes and at the proof sizes named in the requirements (4 instruments,
  2 pairs, 2 sessions, 2 replay frames). At two lanes or two channels the arbiter and the book still
  give width warnings.

Verification gaps
-----------------

- No top-level test yet covers silence windows, replay buffer exhaustion, parity errors, kill and
  heartbeat, host pair commands or a full event queue. The reference model does not model them.
- The design review's verify-mode case with several queued two-leg orders and a bad FCS, checking
  positions and tokens right after, has no test yet.
- Line and branch coverage is not measured yet.
- ``tbt_line_arb.sv`` holds about 700 lines of logic, over the team's limit of about 600 for one file.
- A bad verdict that arrives while the last beat of a good replay still waits for the extractor is
  broadcast at once, and that beat is taken after it. No test covers this case.
- The lanes treat a channel's gap status as an inhibit in every cycle, so a short glitch of that
  status would drop triggers silently. No assertion guards it yet.

Open questions of the specification
-----------------------------------

- Whether the ORDER_SENT flag for a send before the verdict is set when a good verdict arrives
  between the start word and the last FCS byte.
- Whether a bad live frame may raise MSG_OVERRUN for the bytes the arbiter blanks after its verdict.
- What a pending timeout of 0 means.
- When the next order may start after an order is cancelled just before its start word.
- The collar uses the committed top carried by the leg's last message, which is zero right after a
  book-load frame, so near-maximum prices fail the collar unless it is set very wide.
