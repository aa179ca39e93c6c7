Fixed-point decoder rules
=========================

The threshold engine works in the error domain. Every information and parity
bit has a hard decision h taken from its channel LLR, and the engine estimates
the error e-hat on top of it, so the decoded bit is x_hat = h XOR e-hat. The
rules below fix every width, rounding and saturation from the input byte to the
stored extrinsic. The reference model (``dv/model``) implements exactly these
rules, and the RTL must match it in every extrinsic and x_hat of every call.
The widths are named in ``hnl_pkg``.

Input LLRs
----------

You give the decoder one signed byte per transmitted bit, in stream order, with
a positive value meaning bit 0 and zero meaning no information. The front end
treats the bytes in this order:

#. It depunctures each transmission into T systematic bytes (only for t < L),
   then N upper and N lower parity bytes. A punctured parity bit enters as 0.
#. With HARQ combine set, it adds the stored HARQ byte of the same depunctured
   position, saturating to -127..127. With HARQ store set, it writes this sum
   back, so the HARQ buffer always holds full bytes.
#. It saturates every value to -31..31 (``LLR_W`` = 6 bits) on its way into the
   stores.

The channel of the model and the testbenches sends bit 0 as +1 over AWGN and
forms the byte clip(floor(Q · 2y/σ² + 0.5), -127, 127), with the noise
variance σ² = 1/(2·R·Eb/N0) and R the payload bits of the chain over its
transmitted bits. The quantization gain is Q = 4, so one LLR step is 0.25 and
the saturated range covers real LLRs up to 7.75. The noise comes from a seed
name, which ``seed_of`` turns into the same 64-bit seed on every host.

Arithmetic of one call
----------------------

A call reads, for each information bit of its column, the channel LLR y and the
other component's extrinsic A_bit as its a-priori (E2 for an upper call, E1 for
a lower call), and for each parity step the parity LLR.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
     - Range
     - Rule
   * - channel LLR y
     - 6-bit signed
     - -31..31
     - h = (y < 0)
   * - stored extrinsic E1, E2
     - 7-bit signed, bit domain
     - -63..63
     - -64 is never stored
   * - a-priori A_err
     - 7-bit signed
     - -63..63
     - h ? -A_bit : A_bit
   * - information reliability r
     - 8-bit signed
     - -63..94
     - \|y\| + A_err, exact
   * - parity reliability
     - 6-bit unsigned
     - 0..31
     - \|y_par\|, hard decision y_par < 0
   * - member magnitude
     - 7-bit unsigned
     - 0..94, 127 for none
     - \|r\|, sign = (r < 0)
   * - message
     - 8-bit signed
     - -127..127
     - see below
   * - message sum S
     - 11-bit signed
     - \|S\| ≤ 762
     - sum of the J messages, exact
   * - vote V
     - 11-bit signed
     - exact
     - r + S
   * - scaled sum
     - 16-bit signed
     - exact
     - S · scale
   * - extrinsic E_err
     - 7-bit signed
     - -63..63
     - clamp((S · scale + 8) >>> 4)

Check n (n = 0 to N-1) has as members the stream-i bits at step n-b for every
tap b of g_i, and the parity bit at step n. Its syndrome is the XOR of the
members' hard decisions, taken from the channel only. Over the members that are
not known zeros, min1 is the smallest magnitude, min2 the second smallest
(equal to min1 when two members hold it), and P is the syndrome XOR the signs
of the members. A missing minimum is MAG_INF = 127.

The message to information member j of check n has the magnitude
max(min1 - offset, 0), or max(min2 - offset, 0) when j holds min1, and it is
negative when P XOR sign_j is 1. Either member of a tie may be taken as the
holder of min1, because the result is the same.

Bit l of stream i receives one message from each check l+b (b in g_i), and
these checks always lie inside the N parity steps. The vote decides e-hat = 1
only when V < 0, so a vote of exactly zero decides "no error". The extrinsic
E_err scales the message sum alone, rounds half up (the shift is arithmetic),
and clamps to -63..63. It is stored in the bit domain as
E_bit = h ? -E_err : E_err.

.. list-table::
   :header-rows: 1

   * - Profile field
     - Format
     - Default
   * - offset
     - 4-bit unsigned, LLR steps
     - 1
   * - scale
     - 5-bit unsigned, 4 fraction bits (value scale/16)
     - 12 (0.75)

Known zeros and erasures
------------------------

A known zero is a bit whose value the decoder knows to be 0: a bit of a
zero-padded block (t < 0 or t ≥ L) in a coupled column, an unused position of
the last information step when k does not divide T, and every bit of a tail
step or of a step before 0. A known zero has hard decision 0 and is left out of
every minimum and of the sign product, as if its magnitude were infinite. It
receives no extrinsic and no decision, and the call writes nothing for it.

An erased (punctured) parity bit is not a known zero. It enters with LLR 0, so
its hard decision is 0 and its magnitude 0. A check whose parity is erased
therefore has min1 = 0, and every member except the parity bit gets a message
of magnitude 0. A component whose parity is fully punctured sends extrinsics of
0 only.

Decision feedback
-----------------

When the profile's decision-feedback bit (``SH_SCHED`` bit 15) is set, a call
corrects the sign of each message with the decisions it has already taken for
the other members of the check. The rule is that of the architecture guide,
Decision feedback. With the bit clear, every call runs as described above and
every result is unchanged.

A call decides its steps in groups of eight, one engine row each. Step n of the
call (n = 0 to N-1) belongs to group floor(n/8). A call runs its steps upward in
either sweep direction, which orders only the columns. The bits of one group are
decided together, and their decisions act only on bits of later groups.

Every information bit of the call that is not a known zero has the definite
sign s = (r < 0) and, once its group is decided, its decision e-hat. Its flip
is f = e-hat XOR s, which is 1 when the messages overturned the bit's own
reliability. Parity bits and known zeros have f = 0 and are never fed back.
The known zeros include the steps before 0, the tail steps (n ≥ S), the bits of
zero-padded blocks and the unused positions of the last step.

Bit l of stream i receives, from each check c = l+b (b in g_i), the definite
message of the previous sections, negated when the feedback parity F(c, l) is 1.
F(c, l) is the XOR of the flips of the information members of c whose step lies
in a group strictly before the group of l. Members in the group of l or in a
later group never count. The syndrome, min1, min2, the holder of min1, the sign
product and the offset are those of definite decoding, taken over all the
check's members, so only the signs change. A message of 0 stays 0, and because
the message range -127..127 is symmetric, negation never overflows.

For example, with the default taps bit 9 of stream 0 lies in group 1 (steps 8
to 15), and its check 12 (tap 3) has the stream-0 members at steps 12, 9, 8 and
0 and the stream-1 members at steps 12, 10 and 5 (the member at step -1 is a
known zero). Only the members at step 0 of stream 0 and step 5 of stream 1 lie
in group 0, so F(12, 9) is the XOR of their two flips.

The message sum S, the vote V = r + S, the decision and the extrinsic then
follow the arithmetic of one call from the corrected messages, with the same
widths. A vote of exactly zero after correction decides "no error". The
syndromes that the model reports stay the definite ones. Only a lower call
writes e-hat and x_hat, and the flips of an upper call are used within that
call and then dropped. Early termination, the CRC and the call counts act on
the decisions formed this way, exactly as in definite mode.

In hardware the rule is kept in a feedback syndrome register of m+8 check
positions, cleared at the first row of each call. Each row reads F at positions
l+b for the taps of every bit, corrects the bit's J message signs and forms the
sign of its vote. The row's flips are then XORed into positions l+b for every
tap b of each bit's generator, ready for the next row. Because a member at
step n' with tap b' belongs to check c = n'+b', position c then holds the XOR
of the flips of c's members in earlier groups, which is F(c, l) for every bit l
of the row that reads it.

Decisions and early termination
-------------------------------

An upper call writes E1 alone. A lower call writes E2 for every position of its
column that belongs to a block of the chain, and x_hat = h XOR e-hat for the
positions of blocks t to t+w−1. The sub-blocks of blocks t−1 (and t−2 when
m_sc = 2) that still lie in the window's first columns keep the decisions that
were output with them. New blocks enter the window with E1 = E2 = 0 and
x_hat = h.

A lower call also compares the new x_hat of every position it writes with the
stored one. When the profile's change-window bit is 0, the no-change rule
watches the positions of the target block t. When it is 1, it watches every
position that a lower call of the window writes, which covers blocks t to
t+w−1. A sweep flags a change when any lower call of the sweep, in any of its
I_V exchanges, changes a watched decision.

Sweep h of a window runs forward (columns in rising order) when h is odd, and
in reverse when h is even. When the profile's first-sweep-reverse bit is set and
the job has early termination on, the directions swap, so sweep 1 runs in
reverse, sweep 2 forward, and so on. A job with early termination off always
starts forward, whatever the bit says.

With early termination on, the decoder takes a verdict at the end of every sweep
h with h ≥ the minimum sweep count, including the last sweep. The verdict stops
the window with stop reason 1 when the CRC length C is not 0 and the checked
blocks pass their CRC. The checked blocks are the target block alone when the
profile's CRC-next bit is 0, and the target block and block t+1 when it is 1. Each
block's CRC is computed over that block's own x_hat as it stands at the end of
sweep h. Otherwise the verdict stops the window with stop reason 2 when the sweep
flagged no change. A window that runs every sweep without a stop reports stop
reason 0. The calls used are 2 · (window width) · I_V · (sweeps run).

Block t+1 is absent in the last window of a chain (t = L−1), and the CRC rule
then checks the target block alone. In every other window block t+1 is present. When
w = m_sc+1, the lower call of column t+m_sc+1, which no window has visited yet,
owns the positions Pi(p) of block t+1 for p in its last sub-block. The CRC of
block t+1 therefore covers the hard decisions h at those positions. The window width shrinks at the chain end, and the calls follow it.
The window-wide change flags then cover fewer columns. The first window of a
chain and chains of one block need no other case. With C = 0 only the no-change
rule applies and the CRC-next bit has no effect.

.. list-table::
   :header-rows: 1

   * - Status bits
     - Field
   * - [1:0]
     - CRC result: 0 no CRC, 1 pass, 2 fail
   * - [3:2]
     - stop reason: 0 all sweeps, 1 CRC pass, 2 no change
   * - [11:8]
     - sweeps run
   * - [24:16]
     - calls used

Every other bit is 0. The CRC result is taken from the target block's x_hat at
the window end, whether or not early termination is on.

CRC
---

The CRC is a non-reflected shift register of C bits (16, 24 or 32) with the
programmable polynomial (the C low bits, the x^C term implicit) and initial
value, and no final XOR. The payload bits enter in position order 0 to T-C-1,
each as fb = b XOR r[C-1], r = (r << 1) mod 2^C, and r ^= poly when fb is 1.
Position T-C+i of the block then carries r[C-1-i], so the register's MSB comes
first. The decoder recomputes the register over x_hat[0..T-C-1] and compares it
with x_hat[T-C..T-1]. The model's profile defaults are the polynomials 0x1021,
0x864CFB and 0x04C11DB7 with initial values 0xFFFF, 0xB704CE and 0xFFFFFFFF.
A bit stream of 8-bit characters fed MSB first gives the usual check values
(0x29B1, 0x21CF02 and 0x0376E6E7 for "123456789").

Floating-point mode
-------------------

The model's floating-point mode runs the same schedule on real numbers. The
channel LLR is 2y/σ² without quantization or saturation, the offset is the
profile offset divided by Q (the LLR step), the scale is scale/16, and neither
the messages nor the extrinsics are rounded or clamped. Known zeros and
erasures follow the rules above. With the feedback bit set, the floating-point
mode runs the same feedback schedule, with the flips taken from the signs of
the real-valued votes and reliabilities. The fixed-point and feedback studies
below compare the two modes.

Model studies
-------------

The studies decode chains of 50 blocks of the default profile (k=2, m=13,
J=4, m_sc=1, w=3, T=400, I_V=1, I_H=4, CRC 16) on named seeds, and count the
payload bits and blocks in error. They run outside CI, write their tables to
``build/model`` and print a summary line.

.. list-table::
   :header-rows: 1

   * - Study (make target)
     - Target
     - Measured
     - Result
   * - Fixed against floating point (``make study-fixed``)
     - BER 1e-3 within 0.25 dB of the floating-point mode
     - 3.222 dB fixed, 3.216 dB floating, gap 0.005 dB (12,800 blocks per point)
     - met
   * - Early termination (``make study-et``)
     - at most 14.4 calls per target block with at most 1.1 times the block errors of the fixed schedule, at 0.5 dB above its BER 1e-3 point
     - chosen profile: 12.53 calls per block, 684 block errors against 687 (0.996 times), at 3.741 dB over 96,000 blocks
     - met
   * - Decision feedback (``make study-feedback``)
     - BER 1e-3 of feedback within 0.25 dB of the floating-point mode of the same feedback schedule
     - 2.987 dB fixed, 2.983 dB floating, gap 0.005 dB (25,600 blocks per point)
     - met

The fixed-point study kept the starting values (Q = 4, offset 1, scale 12), so
no intermediate width was widened. At equal BER the two curves are within
0.01 dB of each other from BER 1.7e-2 down to 3.7e-4. At 3.6 dB, the lowest
point (BER 9.4e-5 fixed and 8.1e-5 floating, from 460 and 398 bit errors), the
gap is 0.02 dB.

The feedback study decodes every chain three times on the same noise, with
feedback in fixed point, with feedback in floating point and with definite
decoding in fixed point, all with early termination off. Feedback decodes
better than definite decoding. It reaches BER 1e-3 at 2.987 dB, and definite
decoding at 3.221 dB, so the gain is 0.234 dB.

.. list-table::
   :header-rows: 1

   * - Eb/N0 (dB)
     - Feedback, fixed
     - Feedback, floating
     - Definite, fixed
   * - 2.4
     - 1.617e-2
     - 1.570e-2
     - 2.930e-2
   * - 2.6
     - 7.623e-3
     - 7.378e-3
     - 1.662e-2
   * - 2.8
     - 3.080e-3
     - 2.925e-3
     - 8.184e-3
   * - 3.0
     - 9.261e-4
     - 9.034e-4
     - 3.075e-3
   * - 3.2
     - 2.898e-4
     - 2.997e-4
     - 1.137e-3
   * - 3.4
     - 1.029e-4
     - 9.064e-5
     - 3.404e-4

Each point holds 9,830,400 payload bits. At 3.4 dB feedback made 419 block
errors in fixed point against 808 for definite decoding. The run took 831 s
with four workers (``STUDY_WORKERS=4``). Its definite crossing of 3.221 dB
agrees with the fixed-point study's 3.222 dB from other seeds.

The early-termination study measures the fixed schedule's BER 1e-3 point on its
own noise, with 6,400 blocks at each of 3.0, 3.2 and 3.4 dB. It found 3.241 dB and
runs at 3.741 dB. The fixed-point study's 3.222 dB comes from other seeds and
12,800 blocks a point, so the two points differ by 0.019 dB.

The early-termination study decodes the fixed schedule and every variant on the
same noise. ``make study-et STUDY_ET_ALL=1`` first screens 63 variants on 4,800
blocks and then runs the chosen profile and the two cheapest variants that met
both figures in the screen on 96,000 blocks. ``make study-et`` alone runs the
chosen profile at full size and gives the verdict. Both write every row to
``study_et.csv``. The screen crossed these factors:

- the decisions that the no-change rule watches (the target block, the target
  and the next block, every decision of the window, or none for comparison) and
  the first sweep from which it applies (1 or 2), at every minimum sweep count
  from 1 to 4, with the CRC of the target block;
- the same with the CRC of the target and the next block, at minimum counts 1
  and 2, and at 1 with verdicts after reverse sweeps only;
- a floor of 4 or 6 sweeps on the next block, with either CRC;
- a reverse first sweep in every window, with the CRC of both blocks and each
  change scope, and with the CRC of the target alone and no change rule.

The floor counts the sweeps that block t+1 has received in every window it
was part of. It is not put on the newest block of the window, because that
block always enters with no sweeps, and such a floor would equal the minimum
sweep count.

In the screen the fixed schedule had 32 block errors. The first sweep of the
no-change rule made no difference except with the target block watched alone,
where sweep 2 is shown. The last column gives the block errors against the
fixed schedule.

.. list-table::
   :header-rows: 1

   * - CRC
     - No change over
     - Other settings
     - Calls per block
     - Error ratio
   * - target
     - target (from sweep 2)
     - minimum 1, 2, 3, 4
     - 8.25, 12.15, 17.90, 23.84
     - 4.72, 2.91, 1.28, 1.00
   * - target
     - target and next
     - minimum 1, 2, 3
     - 8.37, 12.23, 17.92
     - 1.97, 1.56, 1.16
   * - target
     - window
     - minimum 1, 2, 3
     - 8.39, 12.24, 17.93
     - 1.66, 1.44, 1.06
   * - target
     - none
     - minimum 1, 2, 3
     - 8.41, 12.27, 17.94
     - 1.31, 1.22, 0.97
   * - target
     - none
     - floor 4, 6
     - 12.24, 17.84
     - 1.41, 1.03
   * - target
     - target and next
     - floor 4, 6
     - 12.20, 17.84
     - 1.78, 1.19
   * - target and next
     - target (from sweep 2)
     - minimum 1, 2, verdicts after reverse sweeps
     - 12.00, 12.40, 12.74
     - 2.81, 2.84, 2.44
   * - target and next
     - target and next, window, none
     - minimum 1
     - 14.49, 14.59, 14.69
     - 1.09, 1.00, 0.94
   * - target and next
     - target and next, window, none
     - minimum 2
     - 14.93, 15.03, 15.13
     - 1.09, 1.00, 0.94
   * - target and next
     - target and next, none
     - floor 4
     - 14.91, 15.10
     - 1.09, 0.94
   * - target and next
     - target and next, window, none
     - verdicts after reverse sweeps
     - 16.75, 16.82, 16.85
     - 1.00, 1.00, 1.00
   * - target and next
     - target and next, window, none
     - reverse first sweep
     - 12.20, 12.47, 12.61
     - 1.06, 0.97, 0.97
   * - target
     - none
     - reverse first sweep
     - 7.45
     - 1.25

With the target's CRC alone no setting meets both figures. A window that stops
once its target is right leaves block t+1 short of sweeps, and the loss then
shows in that block's own window. Neither a higher minimum nor a floor on the
next block repairs this at a cost below 14.4 calls. Checking the CRC of block
t+1 as well keeps the block errors at the fixed schedule's, but with forward
first sweeps block t+1 is still wrong after sweep 1 in most windows, so the cost
stays above 14.4 calls. Starting every window in reverse sends the newest
column's information through block t+1 and on to the target within the first
sweep, and the cost falls to about 12.2 calls. A higher minimum only adds calls
once both figures are met, so the reverse first sweep was screened at a minimum
of one sweep alone.

The screen ranked the change flags of the target and the next block cheapest,
but at full size they gave 1.13 times the block errors. The chosen profile is
therefore the cheapest variant that met both figures at full size, and it keeps
both rules of the requirements: the CRC of the target and the next block, change
flags over every decision of the window from sweep 1, a reverse first sweep and a
minimum of one sweep. At full size the study measured:

.. list-table::
   :header-rows: 1

   * - Variant (96,000 blocks at 3.741 dB)
     - Calls per block
     - Block errors
     - Error ratio
   * - Fixed schedule
     - 23.84
     - 687
     - 1.00
   * - Chosen profile
     - 12.53
     - 684
     - 0.996
   * - Change flags of the target and the next block, from sweep 1
     - 12.24
     - 773
     - 1.13
   * - The same from sweep 2
     - 12.24
     - 771
     - 1.12

The chosen profile stopped 90,850 windows on the CRC rule, none of them with a
wrong block, and 2,990 on the no-change rule, 431 of them with a wrong block.
The screen and the full-size run were repeated after lower calls stopped writing
decisions of the blocks left of the target. The screen's figures did not change, and
at full size one window moved from the CRC rule to the no-change rule.
The model's default profile keeps all three early-termination bits at 0 and a
minimum of one sweep, so you set them in every profile that enables early
termination.
