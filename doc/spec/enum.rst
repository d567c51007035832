Enumeration and die state
=========================

The enumeration unit (``kvr_enum``) owns the die state. A die leaves reset in
LISTEN and reaches RUN through the states below. The protocol section gives
the rules that the Murphi model checks.

=======  ===================================================================
state    what the die does
=======  ===================================================================
LISTEN   Toggles ROUT every 64 cycles and times RIN toggles against its own
         clock for entropy. Hearing any frame other than CLAIM sends it to
         JOIN. After 36,864 quiet cycles it contends.
CONTEND  Waits a random backoff and sends CLAIM with a random 32-bit nonce.
         Its own CLAIM delivered makes it index 0, the ring starter and the
         timing leader. Another die's CLAIM delivered first makes it a
         follower of that nonce, and it withdraws its own request.
RING     The starter sends the token ``(1, own live phases)`` on ROUT and
         announces itself. Every other die takes the token's die count as
         its index and its phase count as its first global phase, adds
         itself, forwards the token and sends ANNOUNCE. The returning token
         gives D and N, and the starter broadcasts ENUM.
CHARGE   The sequencer measures every phase in global order.
START    The leader sends START once its sequencer is done. The end of the
         START frame aligns every die's frame timer, sets the frame number
         to 0 and starts soft-start.
RUN      The die regulates. The frame number advances at every frame start.
JOIN     The die joins a running stack, defined with the stack.
=======  ===================================================================

Entropy
-------

Dies that share a reset and sample the same output see equal inputs, so the
seed must come from each die's own oscillator. While listening the die counts
its own cycles over every 16 RIN toggles and folds each count, with the low
bits of its current samples, into a 32-bit LFSR. The CLAIM nonce and the
backoff (0 to 255 times 8 cycles) are drawn from it again on every try. Two
dies whose nonces are equal on every draw cannot be told apart, and we
assume distinct nonces.

Live phases
-----------

A local phase is live when its enable bit in CTRL is set, its stage does not
report code 1023 and no overcurrent fault is latched for it. Live phases take
consecutive global numbers in local index order, starting at the first
global phase that the token gave.
