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

Decisions and early termination
-------------------------------

An upper call writes E1 alone. A lower call writes E2 and x_hat = h XOR e-hat,
and it flags a change when the new x_hat of any bit of the target block differs
from the stored one. New blocks enter the window with E1 = E2 = 0 and x_hat = h.

With early termination on, the decoder evaluates at the end of every sweep h
with h ≥ the minimum sweep count, including the last sweep. It stops the window
when the CRC length is not 0 and the target block's x_hat passes its CRC (stop
reason 1), or else when no lower call of the sweep flagged a change (stop
reason 2). A window that runs every sweep without either rule firing reports
stop reason 0. The calls used are 2 · (window width) · I_V · (sweeps run).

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
erasures follow the rules above. The fixed-point study below compares the two
modes.

Model studies
-------------

Both studies decode chains of 50 blocks of the default profile (k=2, m=13,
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
     - minimum sweep count 3: 17.91 calls per block, 902 block errors against 687 (1.31 times), at 3.741 dB over 96,000 blocks
     - missed

The fixed-point study kept the starting values (Q = 4, offset 1, scale 12), so
no intermediate width was widened. The two curves are within 0.01 dB of each
other from BER 1.7e-2 down to 9e-5.

The early-termination study measured every minimum sweep count on the same
noise. No count meets both targets, so the table gives the count nearest to
both:

.. list-table::
   :header-rows: 1

   * - Minimum sweeps
     - Calls per block
     - Block errors
     - Against fixed schedule
   * - 1
     - 8.28
     - 3,595
     - 5.23
   * - 2
     - 12.18
     - 1,849
     - 2.69
   * - 3
     - 17.91
     - 902
     - 1.31
   * - 4
     - 23.84
     - 687
     - 1.00

Most of the extra block errors come from the no-change rule. At a minimum of
two sweeps, 1,554 of the 1,583 windows that stopped on it held a wrong block,
and the fixed schedule decoded 1,098 of those blocks. With the CRC rule alone
the study measured 12.30 calls and 1.26 times the block errors at a minimum of
two sweeps, and 17.95 calls and 1.05 times at three. The rest of the loss comes
from the newest blocks of a window, which get fewer sweeps when earlier windows
stop early. The study chooses a minimum of three sweeps. The model's default
profile keeps a count of 1, and you set the count in every profile that
enables early termination.
