# Reference model readings

Where the interface specification left a choice open, the model took a reading of its own. Those
readings are now rules of the specification, and a test that depends on one of them should name
its section. They are found in these sections:

- Core reset alone: events lost at a core reset.
- APB reset alone: `STATUS` after an APB reset, and a commit aborted before its copy has started.
- Orbit and timebase: `ocr_i` on an orbit start, a resynchronization requested before the first
  bc0, misplaced and missing bc0 pulses, and the pulse that performs a resynchronization.
- Frame acceptance: headers near a skipped slot, a header that abandons a frame, a payload word
  where the trailer is due, and words on a clock with `link_up_i` low, which end no delivered half.
- Link states: when a verdict changes the state, the bank of `QUAL_COUNT` and `ERR_LIMIT`, a link
  that was down before its verdict, and a verdict on the clock of a resynchronization.
- Data delivery and link error bits: `link_up_i` low on the verdict clock.
- Error word: the clocks covered by the bc0 bit, the end of a resynchronization, and the ecc bit,
  which output buffer errors leave clear.
- Memory protection: double-bit errors in null words and in links that are not delivered.
- APB-domain registers and Core-domain registers: a `CTRL` write while a commit is pending,
  `CONFIG_LOST` after power-on and after a core reset that starts inside an APB reset, and the
  counters of links and regions that the build does not have.
- Track and calorimeter linking, Candidates of a region and Pile-up weighting: the charged sum of
  a cluster, the neutral candidates, the candidate position, the pile-up neighbours and the
  `NEUTRAL_PT_MIN` cut without a vertex.

## Testbench conventions

- Clock t is the t-th rising edge of `clk_i` after `rst_ni` is sampled high, and the inputs and
  outputs of clock t are the port values at that edge. Word 0 of slot k is then on clock
  N(k) + 471.
- The block ignores its inputs on clocks 0 and 1, while its reset is released (Clocks and
  resets). The testbench keeps `bc0_i` low and sends no frames for the first four clocks.
- The testbench calls the model's core reset only when `rst_ni` falls, and the APB domain is then
  out of reset. The resets at power-on are part of `bpf_model_init()`, so `STATUS` reads 0 after
  them in whichever order they end.
- The testbench tells the model when a commit copy has completed, and the model flags an orbit
  start that lies between the earliest possible completion and that call.
- Inside the window after a core reset either outcome of a `CTRL` write is allowed (Core reset
  alone). The testbench tells the model which one the block took, from `PSLVERR` for a write with
  `RESYNC` or `CLEAR` and from `ABORT_CORE` for `COMMIT` alone.
- The model counts link, region and memory counters at the verdict, and `EVENTS`,
  `JET_OVERFLOW` and `TAU_OVERFLOW` on the trailer clock. The block counts the region and memory
  counters later, so a counter read is checked against the range of values over its request
  window, and the memory counters are read once they have settled.

## Memory error injection

- A flip given for clock t lands after the rising edge of clock t and before the next one. It
  belongs to event k when t lies in the flip window of its buffer after W(k) and the address
  carries the sequence parity of event k. Any other flip is outside the model, except one in rows
  62 and 63 of an event buffer. Those rows are never written, because a frame has 62 payload
  words, and a flip there never counts and never drops anything.
- Flips of one word count together only when they land on the same clock. Between two clocks the
  scrubber may read the word, correct the first flip and write it back over the second, so a flip
  of the same word on another clock is outside the model.
- Tests flip single bits only in words that are read before they are rewritten, or in words that
  nothing rewrites (the event buffer of a link that is down), because the count of a word
  rewritten unread is left open.
- A payload word at the pins on clock t is in the buffer from the edge of clock t + 2, unless the
  lane is masked and writes nothing, and a flip of its row before clock t + 2 is an ambiguity.
  Every row of a delivered frame is stored by the edge of W, so this only meets a frame whose
  trailer comes too late.
- A single-bit flip in rows 0 to 61 counts when its half holds a delivered frame after the verdict
  of its event (Memory protection), and never otherwise. On a link that is not delivered only the
  scrubber can find it. The model counts it at the verdict and flags an ambiguity when a header or
  a masked verdict of that parity ends the half less than 128 slots after the flip, since the
  scrubber may not have read the word by then.
