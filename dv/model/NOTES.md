# Reference model readings

The model follows the interface specification. Where the text leaves a choice open, it takes the
reading below, one per line. A test that depends on one of these points should say so.

## Clocks, reset and timebase

- Clock t is the t-th rising edge of clk_i after rst_ni is sampled high, and inputs and outputs on clock t are the port values seen at that edge, so word 0 of slot k is on clock N(k) + 471.
- Clocks 0 and 1 after the core reset are the synchronous reset release and their inputs are ignored, so a testbench keeps bc0_i low and sends no frames for the first four clocks.
- An ocr_i pulse on an orbit start clock applies to that orbit start, so O becomes 0 there.
- A resynchronization is an orbit start like any other, so O increments (or goes to 0 after ocr_i), and only the first start after reset sets O to 0 unconditionally. The exception is the late bc0 of the interface rules, which leaves O unchanged.
- The late bc0 rule looks only at the most recent orbit start, and the 19,602 clocks are counted from that start to the clock of the late bc0.
- A misplaced bc0 requests a resynchronization that is performed at the next bc0 after it, never at the misplaced bc0 itself.
- The bc0 that performs a resynchronization is not checked for its phase and is never a bc0 error.
- Every orbit start without bc0 counts as a bc0 error, also while a resynchronization is already requested.
- The bc0 error bit of an event covers the clocks after the previous scheduled slot start up to and including its own slot start.
- A resynchronization requested while the timebase is stopped is merged into the first start.
- When an orbit start both flips the epoch and performs a resynchronization, the epoch flips first and the frame and crossing offsets are loaded from the new bank.
- A header on a clock where a skipped slot would have started belongs to the most recent scheduled slot start, so it opens a frame only within 8 clocks of that start.

## Link lanes and states

- A header that abandons an open frame opens a new one when it falls in the header window of the most recent slot start.
- A payload word after the 62nd and before the trailer abandons the frame.
- A trailer outside an open frame is ignored.
- Delivery and the link error bits use the link state held before the verdict clock, even when link_up_i drops on the verdict clock itself.
- A link that was DOWN before the verdict clock ignores the verdict and only moves to HUNTING (when link_up_i is high).
- State changes from a verdict take effect on the verdict clock W(k), which is what LINK_STATE and the resynchronization flag see.
- On a clock with both a verdict and a resynchronization, the verdict is applied first and the resynchronization then sends QUALIFYING and ACTIVE links to HUNTING.
- The lock-lost counter counts only the transition from ACTIVE to HUNTING at the error limit, never one forced by a resynchronization or a drop to DOWN.
- A link whose link_up_i is low on its verdict clock is DOWN for that verdict: nothing is delivered and the missing bit is set.
- QUAL_COUNT and ERR_LIMIT at a verdict come from the bank of that slot's epoch.
- The resynchronization flag is updated after the link updates of a clock, a slot starting on that clock takes the updated flag, and the flag can end on the resynchronization clock itself when every link is masked or down.
- Only the links of the build take part in the end condition of a resynchronization.

## Configuration and registers

- The testbench tells the model when a commit copy has completed, and the model flags the case where an orbit start lies between the earliest possible completion and that call.
- A CTRL write with COMMIT while COMMIT_PENDING is set has no effect at all, so RESYNC and CLEAR in the same write are dropped too.
- A CTRL write with RESYNC or CLEAR during a core reset has no effect at all, and a COMMIT written while the core is in reset is aborted at once with ABORT_CORE.
- Inside the window after a core reset the model does not choose between the two outcomes of a CTRL write. The testbench tells it which one the block took, from PSLVERR for a write with RESYNC or CLEAR and from ABORT_CORE for COMMIT alone.
- An APB reset returns STATUS (with CONFIG_LOST and ABORT_CORE) and the shadow registers to their reset values, and a commit not yet completed counts as aborted with ABORT_APB set.
- After power-on (both resets) STATUS reads 0, so a testbench that holds the core reset beyond the APB reset calls the core reset of the model as well.
- A core reset drops every event whose trailer has not left the block.
- Link counters for links and region counters for regions that the build does not have read as zero without PSLVERR.
- Link counters increment at the verdict, region counters at the verdict in the model (later in the block), and EVENTS on the trailer clock, so a counter read is checked against the range of values over its request window.

## Event processing

- Candidate phi is the wrapped phi in -720 to 719, and candidate eta is the input eta.
- Neutral candidates are neutral hadrons and photons, and both get the pile-up weight.
- When the vertex is invalid no track is kept, so every charged candidate is removed and the neutrals keep weight 256.
- The NEUTRAL_PT_MIN cut also applies when the vertex is invalid.
- The charged sum S of a hadronic cluster includes halo charged hadrons and tracks that the z cut removes later.
- Pile-up neighbours are all kept tracks of the region whatever their identity (electron and muon tracks included).
- A track with a muon assigned is a muon even when EM clusters are assigned to it, and all those EM clusters are photons.
- Only the first slot of a new phase can be skipped, because the next one starts at least 66 clocks after the previous slot start.

## Memory errors

- A flip given for clock t lands after the rising edge of clock t and before the next one, and it belongs to event k when t lies in the flip window of its buffer after W(k) and the address carries the sequence parity of event k. Any other flip is outside the model, except one in rows 62 and 63 of an event buffer, which hold no event data.
- Rows 62 and 63 of an event buffer are never written, because a frame has 62 payload words, so a flip there is never counted and never drops anything.
- Flips of one word count together only when they land on the same clock. Between two clocks the scrubber may read the word, correct the first flip and write it back over the second, so a flip of the same word on another clock is outside the model.
- A single-bit error adds one to its counter whichever read finds it. Tests flip single bits only in words that are read before they are rewritten, or in words that nothing rewrites (the event buffer of a link that is down), because the count of a word rewritten unread is left open.
- An event buffer half holds a delivered frame from a delivering verdict of its parity until a header opens a frame of that parity (a header outside the header window or on a clock with link_up_i low does not count), a masked verdict of that parity or a core reset. A single-bit flip in rows 0 to 61 counts when its half holds a delivered frame after the verdict of its event, and never otherwise, because the word is then rewritten or read by the scrubber while the half does not hold one.
- On a link that is not delivered, only the scrubber can find such a flip. The model counts it at the verdict and flags an ambiguity when a header or a masked verdict of that parity ends the half less than 128 slots after the flip, since the scrubber may not have read the word by then.
- A payload word at the pins on clock t is in the buffer from the edge of clock t + 2 (unless the lane is masked, which writes nothing), and a flip of its row before clock t + 2 is an ambiguity. Every row of a delivered frame is stored by the edge of W, so this only meets a frame whose trailer comes too late.
- A double-bit error in rows 0 to 61 of a delivered link drops the word, sets the ecc bit and counts the event once, also when the word was a null word, since the release cannot tell.
- A double-bit error on a link that is not delivered has no effect, because the release reads only the buffers of delivered links (architecture, Link ingress) and the scrubber never counts a double-bit error.
- The region sorter writes all 32 ranks of every event and the merge reads all of them, so a flip in any candidate buffer word counts, whether or not the word reaches the output ranks. A double-bit error sets the ecc bit and counts the event in CB_UNCORRECTABLE also when the word is sorted as a null or below rank 127.
- A lost word takes part in the global sort even when it held a null word, as long as the word above it is sorted as a candidate, because the merge cannot tell what it held.
- EB_UNCORRECTABLE and CB_UNCORRECTABLE count events, OB_UNCORRECTABLE counts words.
- An output buffer double-bit error leaves the error word alone, because the error word is fixed before the output buffer is read.
- The memory counters increment at the verdict in the model (later in the block), so tests read them once the counters have settled.
