Shoreline-AE interface specification
=====================================

Shoreline-AE encodes the 48 trigger-cell channels of every bunch crossing
with a small convolutional autoencoder and sends one 192-bit frame per
crossing. The block runs on one 440 MHz clock that is locked to the 40 MHz
bunch clock, so every crossing is a slot of exactly 11 core cycles. A frame
describing crossing ``t`` leaves on crossing ``t + L``, where the latency
``L`` is programmed from 8 to 16 crossings. This document specifies what is
seen at the ports and in the registers, to the level a testbench or a
reference model needs. The internal organisation is in the microarchitecture
note.

Ports
-----

All inputs are sampled on the rising edge of ``clk``. All outputs come from
flops, except ``out_strobe``, which is the majority of three flops.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 440 MHz, locked to the bunch clock.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low.
   * - ``bx_marker``
     - in
     - 1
     - Bunch-phase marker from the PLL. High for one cycle in every 11,
       in crossing cycle 0.
   * - ``link_data``
     - in
     - 12 x 32
     - Deserialized input words, one per link and crossing.
   * - ``link_valid``
     - in
     - 12
     - Word strobe per link, one cycle per crossing.
   * - ``fcmd``
     - in
     - 8
     - Fast command, one code per crossing.
   * - ``out_data``
     - out
     - 6 x 32
     - Output frame. Link ``j`` carries frame bits ``[32j+31:32j]``.
   * - ``out_strobe``
     - out
     - 1
     - High for one cycle per crossing, in crossing cycle 0, when a new
       frame appears on ``out_data``.
   * - ``scl_i``
     - in
     - 1
     - I2C clock.
   * - ``sda_i``
     - in
     - 1
     - I2C data, as seen on the pad.
   * - ``sda_oe``
     - out
     - 1
     - Pulls SDA low when high (open drain).
   * - ``i2c_addr``
     - in
     - 3
     - Strap pins, the low three bits of the I2C target address.

Clock, reset and the slot
-------------------------

The block has one clock domain and one reset. The I2C pins are sampled by
the core clock.

Reset
~~~~~

While ``rst_n`` is low every control register is held at its reset value,
``out_strobe`` and ``sda_oe`` are low, ``out_data`` is zero, no lane is
locked and no I2C byte is acknowledged. The release of ``rst_n`` passes
through three reset synchronizers, one for each copy of the triplicated
state, and takes effect two or three cycles after the rising edge.
Buffers, ring words, pipeline registers and the weight SRAM are not reset.
After reset the weight store writes every SRAM word with a zero codeword
(512 cycles) and frames are empty with ``NOT_LOADED`` until the first
commit has loaded a weight set.

A reset asserted while frames flow takes effect at once, at any slot phase,
and the block then starts exactly as after power-up. Frames that have not
left are lost, and the first slot follows the rule below. The shadow
registers are back at their reset values, and frames stay empty with
``NOT_LOADED`` until a weight set has been loaded and committed again.

A reset leaves each part of the block as below.

.. list-table::
   :header-rows: 1

   * - Part
     - State after reset
   * - Timing
     - Slot counters stopped until the first slot. No commit pending, no
       weight set loaded, ``SET_ID`` 0, and the active ``L``, ``A`` and
       ``N`` at the reset values of ``LATENCY``, ``ALIGN`` and
       ``ORBIT_LEN``.
   * - Link aligner
     - Every lane searching with no candidate. ``LANE_STATE``,
       ``LANE_ROTATION`` and ``LANE_CYCLE`` read zero.
   * - Normalizer, MAC array and frame builder
     - Frame configuration at the reset values of the shadow registers.
       ``out_strobe`` low and ``out_data`` zero until the first frame.
   * - Weight store
     - Bank 0 active and the SRAM initialization running. It takes 512
       cycles from the release. Ring repairs are then served from the
       zeroed bank, which replaces the power-up content of the rings, and
       ``STATUS.INIT_DONE`` is set in cycle 5 of the 26th running crossing
       whose cycle 4 follows the initialization. Until then no window
       access or shadow check is served, and no repair is counted. Without
       ``bx_marker``, ``INIT_DONE`` stays low.
   * - Slow control
     - Registers, counters and ``ERROR`` at their reset values, and the I2C
       target idle.

No port accepts a transfer while the logic behind it is in reset. Link
words, fast commands and ``bx_marker`` are ignored, and the I2C target
acknowledges nothing. Inside the block a request is taken by a unit's
triplicated state only when at least two of its copies are out of reset,
because the two copies still in reset outvote the third. The copies leave
reset at most one cycle apart. A request in the first cycle after only one
copy has left reset is therefore dropped, and one in the first cycle after
the second copy has left reset is taken. Copies released a cycle apart
disagree until the late copy has loaded once. Such a release is not an
upset, and the mismatch counters (0 to 6) do not count it.

A pulse on one synchronizer output (for example after an upset) resets
that copy of every triplicated register alone, and the vote restores it
from the other two copies in the next cycle.

Flops kept in one copy (the output frame register, the event registers
and the ``sda_oe`` register) are reset by the majority of the three
synchronizer outputs. They leave reset with the second copy, and a pulse on
one synchronizer output or an early or late release of one synchronizer
does not reach them. Each of the three I2C pin chains has its own pin
synchronizer, reset by the output of its own reset synchronizer.

The first slot
~~~~~~~~~~~~~~

The slot counters do not run until the bunch phase is known. After the
reset release the timing unit watches ``bx_marker``. The first slot is the
crossing whose cycle 0 is a ``bx_marker`` cycle that follows the previous
``bx_marker`` cycle by exactly 11 cycles. Both markers must come after the
internal reset release, so with a marker without transients the first slot
starts at most 14 cycles plus one crossing after ``rst_n`` rises. A
transient restarts the count, so the first slot starts at the second
regular marker after the last transient, and a transient between the first
two regular markers delays it by one crossing. In the first slot the
crossing sequence number, the BX counter and the orbit counter are zero.

From then on the slot counts by itself. A later marker outside cycle 0 is
counted as a phase error and otherwise ignored. A single transient on
``bx_marker`` therefore has no effect once the slot runs, and cannot start
it.

Input links
-----------

Channel code
~~~~~~~~~~~~

Each link word carries four channels of one byte. Channel ``c`` is byte
``c mod 4`` (bits ``8b+7:8b``) of link ``c div 4``. A byte with exponent
``E`` (bits 7:4) and mantissa ``M`` (bits 3:0) decodes to:

- ``8 M`` when ``E = 0``;
- ``(16 + M) * 2^(E+2)`` otherwise.

The decoded value spans 0 to 4,063,232 in 22 bits. The code ``0xFF`` is full
scale and sets ``SATURATED`` in the frame status.

The 48 channels form three tiles of 4 x 4. Channel ``c`` lies in tile
``c div 16``, row ``(c mod 16) div 4`` and column ``c mod 4``, so link
``l`` carries row ``l mod 4`` of tile ``l div 4``.

Link timing and word boundary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``link_valid[l]`` is high for one cycle per crossing, at a cycle ``cs`` of
the slot that is unknown but stable. ``link_data[l]`` must hold its word
from the strobe cycle through cycle ``cs + 3``. The lane samples the word
in cycles ``cs + 1``, ``cs + 2`` and ``cs + 3`` and votes bit by bit, so a
transient on a data pin in one of those cycles has no effect.

The deserializer does not find the word boundary. The lane keeps the voted
word ``R`` of the current strobe and the word ``R'`` of the previous one,
forms the 64-bit window ``V = {R, R'}`` and takes the candidate word at
rotation ``r`` as ``V[r+31:r]``, for ``r`` from 0 to 31.

The rotated word of a strobe in cycle ``cs`` of crossing ``x`` is written
into the lane's alignment buffer in the crossing that contains cycle
``cs + 5``: crossing ``x`` when ``cs <= 5`` and crossing ``x + 1`` when
``cs >= 6``. That crossing is the word's write crossing.

SYNC and delay
~~~~~~~~~~~~~~

Every sender replaces its data word with ``SYNC = 0x25C31E5B`` on the last
crossing of each orbit, the crossing whose BX is ``N - 1``. The senders
follow the same fast commands as the block, so their BX equals the block's
BX for the same crossing.

SYNC has no border: no proper prefix of its 32 bits equals a suffix. Two
occurrences of SYNC in the 64-bit window at different rotations would
overlap in such a border, so SYNC can match at most one rotation of any
window, whatever the data words on either side of it.

The delay ``D`` of a lane is its write crossing minus the sender crossing,
counted in crossings. ``D`` must be 0 to 15.

Lock
~~~~

A lane is either searching or locked.

- A searching lane follows the strobe. On every strobe it looks for SYNC at
  all 32 rotations (the lowest rotation wins). A sighting gives a candidate
  (rotation, ``D``, strobe cycle), where ``D`` is the distance from the
  write crossing back to the most recent crossing with BX ``N - 1`` within
  the last 16 crossings. A sighting with no such crossing is ignored.
- The lane locks when a sighting repeats the previous candidate exactly,
  from the next orbit. If ``D >= A`` it does not lock but sets
  ``REFUSED`` in its status and keeps searching. ``D`` is compared with the
  ``A`` active in the word's write crossing. A sighting that differs
  replaces the candidate, and a candidate whose expected SYNC crossing
  passes without SYNC is cleared.
- A locked lane captures at its locked cycle whether or not the strobe
  comes, writes every crossing and checks SYNC whenever the sender crossing
  of the written word has BX ``N - 1``.

A locked lane drops lock and starts searching when:

- SYNC is missing at its expected crossing on two consecutive orbits (one
  miss is counted and tolerated);
- the strobe is missing, or is seen off the locked cycle, in two
  consecutive crossings;
- ``LINK_RESET`` is received (all lanes), its ``LANE_REALIGN`` bit is
  written or its ``LANE_ENABLE`` bit is cleared;
- a commit makes ``A`` not greater than its ``D`` (it is then refused). The
  lane drops lock at the orbit boundary where ``A`` switches.

The first two are counted as lock losses.

A lane handles each strobe in the state it had in the crossing of the
strobe, even when the word is written in the next crossing. A strobe of
crossing ``k`` therefore gives no sighting after a ``LINK_RESET`` received in
``k``. A lane that drops lock for its strobe does so at the start of the
crossing after the second faulty one, and the aligned read of that crossing
finds it not locked. A lane that misses SYNC on the second consecutive
orbit drops lock at the end of cycle ``cs + 5`` of that strobe, so an
aligned read in that cycle still finds it locked and the next one does not.

``REFUSED`` stays set until the lane locks, ``LINK_RESET``,
``LANE_REALIGN`` or a cleared ``LANE_ENABLE`` bit. While a lane searches,
``DELAY``, ``LANE_ROTATION`` and ``LANE_CYCLE`` keep the values of its last
lock or candidate.

Aligned read
~~~~~~~~~~~~

All lanes are read together in cycle 0 of every crossing ``r``, for sender
crossing ``s = r - A``. A lane contributes its four channels to the frame of
``s`` only when all of these hold:

- the lane is enabled and locked at the read;
- ``s`` is later than the sender crossing of the SYNC on which the lane
  locked;
- the buffer entry holds the stamp of ``s`` with its valid bit, and has no
  uncorrectable error.

A lane that is enabled but fails the first two reads as zero and sets
``LANE_DOWN``. A locked lane that fails the third reads as zero, sets
``LANE_ERR`` and is counted as a stamp mismatch. A disabled lane reads as
zero, sets nothing and does not capture or search. It starts searching
when it is enabled again.

A lane that a commit refuses is no longer locked at the aligned read of the
crossing in which the new ``A`` applies, so that read sets ``LANE_DOWN`` for
it and counts no stamp mismatch.

Fast commands
-------------

``fcmd`` holds one code for a whole crossing. The code of crossing ``k``
must be stable from cycle 3 to cycle 7. The block samples it in cycles 4,
5 and 6 and votes bit by bit, then decodes the voted byte against the 16
codewords of an (8,4) extended Hamming code, whose minimum distance is
four.

.. list-table::
   :header-rows: 1

   * - Code
     - Command
     - Effect, for a code received in crossing ``k``
   * - ``0x00``
     - IDLE
     - none
   * - ``0x1E``
     - ORBIT_START
     - Crossing ``k + 1`` has BX 0. If crossing ``k`` did not have BX
       ``N - 1``, this is an orbit error: it is counted, crossing ``k + 1``
       is marked ``ORBIT_ERR`` and the BX counter is resynchronised. The
       orbit counter advances.
   * - ``0x2D``
     - LINK_RESET
     - Every lane drops lock at the start of crossing ``k + 1``.
   * - ``0x33``
     - COUNTER_RESET
     - The orbit counter is zero in crossing ``k + 1``. BX is unchanged.
   * - others of the table
     - reserved
     - none

The twelve reserved codewords are ``0x4B``, ``0x55``, ``0x66``, ``0x78``,
``0x87``, ``0x99``, ``0xAA``, ``0xB4``, ``0xCC``, ``0xD2``, ``0xE1`` and
``0xFF``. A byte at distance one from a codeword is corrected to it and
counted. A byte at distance two or more from every codeword is counted as
detected and treated as IDLE.

The BX counter runs from 0 to ``N - 1`` and wraps to 0, which also advances
the orbit counter. A natural wrap without ORBIT_START is not an error. The
orbit counter is 24 bits and wraps.

Frame
-----

Layout
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 191:180
     - BX tag of the crossing the frame describes
   * - 179:168
     - Status
   * - 167
     - Anomaly flag
   * - 166:23
     - Latent codes, code ``g`` in bits ``166-9g`` down to ``158-9g``
   * - 22:8
     - Compressed energy sum
   * - 7:0
     - CRC-8 over bits 191:8

The CRC polynomial is ``x^8 + x^4 + x^3 + x^2 + 1`` (0x1D), with a zero
initial value and no final inversion. Bits are shifted in from bit 191
down to bit 8, and the register's bit 7 is frame bit 7. The polynomial is
primitive, so at 184 data bits (a 192-bit codeword) its Hamming distance is
three: every single and double bit error and every burst of up to eight
bits is detected. No 8-bit polynomial reaches distance four at this length.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - ``EMPTY``
     - The frame carries no data. Codes, anomaly and energy are zero.
   * - 1
     - ``NOT_LOADED``
     - No weight set has been loaded since reset, or the last load failed.
   * - 2
     - ``RELOAD``
     - A MAC slot of this crossing fell in a reload window.
   * - 3
     - ``SYNC``
     - The crossing has BX ``N - 1``.
   * - 4
     - ``STAMP``
     - The delay line held no frame for this crossing.
   * - 5
     - ``LANE_DOWN``
     - At least one enabled lane was not usable and read as zero.
   * - 6
     - ``LANE_ERR``
     - At least one locked lane had a stamp, valid or uncorrectable error.
   * - 7
     - ``ZERO_SUM``
     - The 48-channel sum was zero.
   * - 8
     - ``SATURATED``
     - At least one usable channel had code ``0xFF``.
   * - 9
     - ``WEIGHT_ERR``
     - A ring word used for this frame failed parity.
   * - 10
     - ``ORBIT_ERR``
     - The crossing started an orbit after an orbit error.
   * - 11
     - ``SET_ID``
     - Weight set that computed the frame, toggling at each commit.

Frames are of three kinds.

- A data frame has ``EMPTY`` clear, and any of bits 5 to 11.
- An empty frame from the pipeline has ``EMPTY`` and ``ORBIT_ERR`` as for
  a data frame, every other status bit clear except these reasons:
  ``NOT_LOADED`` when its convolution or dense slot ran with no weight set
  loaded, otherwise ``RELOAD`` when one of those slots fell in a reload
  window, and ``SYNC`` when the crossing has BX ``N - 1``. The pipeline
  frame of every such crossing is empty with ``SYNC``, also before any lane
  is locked. ``NOT_LOADED`` and ``RELOAD`` are never set together, so the
  frames of the first commit's window show ``RELOAD`` and the frame read two
  crossings before that window shows ``NOT_LOADED``.
- An empty frame from the output stage has exactly ``EMPTY`` and
  ``STAMP`` set.

Every frame carries a valid CRC. The BX tag of every frame sent on output
crossing ``x`` is the BX of crossing ``x - L``, except during the warm-up
below, where it is zero.

Energy
~~~~~~

The 28-bit sum ``S`` of the 48 decoded channels (zero for channels that
read as zero) is sent as a 15-bit float ``{E[4:0], M[9:0]}``. If
``S < 1024`` then ``E = 0`` and ``M = S``. Otherwise, with ``e`` the
position of the leading one of ``S`` (10 to 27), ``E = e - 9`` and
``M = (S >> (e - 10)) mod 1024``. The value decodes as
``(1024 + M) * 2^(E-1)`` for ``E > 0``.

Encoder
-------

The arithmetic below is exact. The reference model and the RTL must agree
bit for bit.

Features
~~~~~~~~

With ``x_c`` the decoded value of channel ``c`` and ``S`` their sum, the
feature is ``x_c * 2^k / S`` rounded to nearest, where ``k`` is
``NORM_SCALE`` (0 to 15):

- if ``S = 0``, every feature is zero and ``ZERO_SUM`` is set;
- otherwise let ``e`` be the position of the leading one of ``S`` and ``m``
  the twelve bits of ``S`` from the leading one down, zero-filled below bit
  0, so ``m = floor(S / 2^(e-11))`` for ``e >= 11`` and ``m = S * 2^(11-e)``
  otherwise (``m`` is 2,048 to 4,095);
- the reciprocal is taken at the middle of the interval that ``m`` stands
  for, ``R = floor(2^26 / (2m + 1) + 1/2)`` (8,193 to 16,380, 14 bits);
- a decoded channel is ``x_c = u_c * 2^h_c`` with the 5-bit ``u_c`` and
  ``h_c`` of the channel code (``u = M`` and ``h = 3`` for ``E = 0``,
  ``u = 16 + M`` and ``h = E + 2`` otherwise). With ``P_c = u_c * R`` and
  ``n = e + 14 - h_c - k``, the feature is
  ``f_c = min(255, floor((P_c + 2^(n-1)) / 2^n))`` for ``n >= 1`` and
  ``f_c = min(255, P_c * 2^(-n))`` for ``n <= 0``.

``P_c / 2^n`` differs from ``x_c * 2^k / S`` by at most 0.08 LSB wherever
the exact value is at most 255.5. The truncation of ``m`` contributes at
most ``1 / 4097`` of the value, because the reciprocal of the interval's
middle is used, and the rounding of ``R`` at most ``1 / 16386``. The
feature is therefore within 0.58 LSB of the exact value below the clamp.

A single channel carrying the whole sum gives about ``2^k``, so ``k = 8``
maps the full sum to full scale.

Convolution
~~~~~~~~~~~

Tile ``t`` is the 4 x 4 image ``f[t][y][x] = f_c`` with ``c = 16t + 4y +
x``, padded with one zero row below and one zero column to the right. Each
tile has 8 filters of 3 x 3 with signed 6-bit weights ``wc[t][k][dy][dx]``
and stride 2, which gives four output positions ``j = 2 oy + ox``:

``a_acc[t][k][j] = sum over dy, dx of f[t][2oy+dy][2ox+dx] * wc[t][k][dy][dx]``

The activation is ``a = clamp255(rshift(relu(a_acc + CONV_BIAS[8t+k]),
CONV_SHIFT))``, where ``relu(v) = max(v, 0)`` and ``rshift(v, n)`` is
``v`` for ``n = 0`` and ``floor((v + 2^(n-1)) / 2^n)`` otherwise. This is
ONNX ``ConvInteger`` with ``group = 3`` and ``pads = [0, 0, 1, 1]``.

Dense layer
~~~~~~~~~~~

The 96 activations are indexed ``i = 32t + 4k + j``, the flattened ONNX
output order. Each latent ``g`` has 96 signed 6-bit weights ``wd[g][i]``:

``z_acc[g] = sum over i of a[i] * wd[g][i]``

``z[g] = clamp511(rshift(relu(z_acc[g] + DENSE_BIAS[g]), DENSE_SHIFT))``

Anomaly
~~~~~~~

The anomaly flag is set when ``sum over g of |z[g] - LATENT_REF[g]|`` is
greater than ``THRESHOLD``.

Weight layout
~~~~~~~~~~~~~

The MAC array has 224 lanes, each with one weight per cycle of an 11-cycle
MAC slot. Lane ``n`` holds:

- in MAC cycles 0 to 3, ``wc[t][k][dy][dx]`` with ``n = 9(8t + k) + 3dy +
  dx`` for ``n < 216``, and zero for lanes 216 to 223;
- in MAC cycle ``4 + d`` (``d`` = 0 to 6), ``wd[g][14d + i]`` with ``n =
  14g + i``, and zero where ``14d + i >= 96``.

The weight SRAM holds two banks of 253 words. Word ``w = 23m + q`` of a
bank holds the weights of lanes ``10q`` to ``10q + 9`` at MAC cycle ``m``,
lane ``10q + b`` in data bits ``6b+5:6b`` as a two's complement number.
Data bits 63:60 and the lanes past 223 are zero. The block ignores the
bits that this layout gives as zero, but a lane's four words of MAC cycles
0 to 3 must still hold the same weight. Bank 0 is at SRAM addresses 0 to
252 and bank 1 at 256 to 508. The other addresses exist but hold no
weights.

Latency
-------

A frame for sender crossing ``s`` is read from the alignment buffers in
cycle 0 of crossing ``s + A`` and leaves in cycle 0 of crossing ``s + L``.
The fixed depth from the aligned read to the output crossing is ``P = 5``
crossings, so ``L >= A + 5``. The stage budget, counted in cycles from the
aligned read, is in the microarchitecture note. The delay line makes up
the difference ``L - A - 5``, so every frame leaves with zero cycles of
deviation.

Output stage
~~~~~~~~~~~~

In cycle 9 of crossing ``x - 1`` the output stage reads the delay-line
entry of sender crossing ``s = x - L``, with ``L`` as active then, and in
cycle 0 of crossing ``x`` it presents the frame and pulses ``out_strobe``.
``out_data`` holds the frame until the next strobe.

- Counting the first slot as crossing 0, the first frame leaves in cycle
  0 of crossing 1, and ``out_strobe`` fires in cycle 0 of every crossing
  from then on. The frames of output crossings 1 to 32 are empty ``STAMP``
  frames with tag 0 (warm-up).
- If ``s`` is not later than the last crossing sent (``L`` grew), the frame
  is an empty ``STAMP`` frame. Nothing is sent twice.
- If ``s`` skips crossings after the last one sent (``L`` shrank), one
  dropped-frame event is counted and ``s`` is sent.
- If the entry's stamp, valid bit or ECC fails, the frame is an empty
  ``STAMP`` frame and a stamp mismatch is counted.
- A commit that lowers ``A``, or makes ``L`` smaller than the old
  ``A + 5``, leaves output crossings whose sender crossing was never read
  or whose frame reaches the delay line only in its output crossing or
  later. Each of them sends an empty ``STAMP`` frame and counts a stamp
  mismatch.

Slow control
------------

I2C target
~~~~~~~~~~

The target address is ``0b0110`` followed by ``i2c_addr[2:0]``. It runs in
Standard, Fast and Fast-mode Plus, up to 1 MHz. SCL and SDA pass through
synchronizers and a filter that ignores any pulse shorter than 24 cycles
(54.5 ns), then the target samples SDA on the rising edge of SCL and
changes SDA at most 40 cycles after the falling edge of SCL.

The target sees an SCL edge 24 cycles after it reaches the pin and an SDA
edge 26 cycles after. A level first sampled at the clock edge that starts
cycle ``k`` is seen in cycle ``k + 24`` on SCL and ``k + 26`` on SDA. A
written byte takes effect when the target sees the SCL fall that ends its
eighth bit, as it starts the ACK. The target writes it in the next cycle,
and the register holds it from the cycle after. A read byte is taken from
its register in the cycle after the target sees the SCL fall that ends the
address byte, or the SCL rise of the controller's ACK of the byte before.

- A write transfer is START, address with R/W low, the register address
  high byte, the register address low byte, then data bytes. Each data
  byte is written to the current register address, which then increments.
- A read transfer is START (or repeated START), address with R/W high, then
  bytes read from the current register address, which increments after
  each byte. The controller ACKs to continue and NACKs the last byte.
- The register address is kept between transfers, so the usual read is a
  write transfer with the two address bytes only, a repeated START and a
  read transfer.
- The target ACKs its own address and every byte of a write transfer,
  including bytes written to refused or unmapped registers. It does not ACK
  another address or the general call, and it does nothing while in reset.
- A STOP or START in the middle of a byte abandons that byte.

Register access
~~~~~~~~~~~~~~~

Registers are 8 bits at 16-bit byte addresses. An access to an unmapped
address reads as zero, is not written and sets ``ERROR.UNMAPPED``, and so
does a write to a read-only register. Bits outside a register's fields are
not stored and read as zero.

A multi-byte live value (counters, BX, orbit count) is read atomically:
reading its lowest byte captures the whole value, and reading its other
bytes returns the captured value. Multi-byte shadow registers need no such
rule because they apply only at a commit.

Shadow registers and the weight window may be written only while no commit
is pending. A write while one is pending is refused, leaves the register
unchanged and sets ``ERROR.SHADOW_REFUSED``.

Register map
~~~~~~~~~~~~

Access: RO read only, RW read and write, WO write only (reads zero), SH
shadow (read and write, applied at commit).

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x53
     -
   * - 0x0001
     - ``VERSION``
     - RO
     - 0x01
     -
   * - 0x0002
     - ``CONTROL``
     - WO
     - 0x00
     - [0] ``COMMIT``, [1] ``CLEAR_COUNTERS``, [2] ``CLEAR_ERRORS``
   * - 0x0003
     - ``STATUS``
     - RO
     - 0x00
     - [0] ``PENDING``, [1] ``LOADED``, [2] ``RUNNING``, [3]
       ``ACTIVE_BANK``, [4] ``SET_ID``, [5] ``INIT_DONE``
   * - 0x0004
     - ``COMMIT_STATE``
     - RO
     - 0x00
     - [2:0] 0 idle, 1 check, 2 armed, 3 load, 4 switch, 5 copy
   * - 0x0005
     - ``ERROR``
     - RO
     - 0x00
     - sticky, cleared by ``CONTROL.CLEAR_ERRORS``: [0] ``SHADOW_REFUSED``,
       [1] ``COMMIT_BUSY``, [2] ``COMMIT_LATENCY``, [3] ``COMMIT_ORBIT``,
       [4] ``COMMIT_SRAM``, [5] ``ACTIVE_WRITE``, [6] ``LOAD_FAIL``, [7]
       ``UNMAPPED``
   * - 0x0010
     - ``LATENCY``
     - SH
     - 16
     - [4:0] ``L``
   * - 0x0011
     - ``ALIGN``
     - SH
     - 8
     - [3:0] ``A``
   * - 0x0012, 0x0013
     - ``ORBIT_LEN``
     - SH
     - 3564
     - 12 bits, low byte first
   * - 0x0014
     - ``NORM_SCALE``
     - SH
     - 8
     - [3:0] ``k``
   * - 0x0015
     - ``CONV_SHIFT``
     - SH
     - 0
     - [3:0]
   * - 0x0016
     - ``DENSE_SHIFT``
     - SH
     - 0
     - [3:0]
   * - 0x0018, 0x0019
     - ``THRESHOLD``
     - SH
     - 0xFFFF
     - 16 bits
   * - 0x0020 + 2i
     - ``CONV_BIAS[i]``
     - SH
     - 0
     - signed 16 bits, ``i = 8t + k``, 0 to 23
   * - 0x0050 + 2g
     - ``DENSE_BIAS[g]``
     - SH
     - 0
     - signed 16 bits, 0 to 15
   * - 0x0070 + 2g
     - ``LATENT_REF[g]``
     - SH
     - 0
     - 9 bits, 0 to 15
   * - 0x0100, 0x0101
     - ``LANE_ENABLE``
     - RW
     - 0x0FFF
     - bit per lane, applies at once
   * - 0x0102, 0x0103
     - ``LANE_REALIGN``
     - WO
     - 0
     - bit per lane, drops lock on write of 1
   * - 0x0110 + l
     - ``LANE_STATE[l]``
     - RO
     - 0
     - [0] ``LOCKED``, [1] ``REFUSED``, [7:4] ``DELAY``
   * - 0x0120 + l
     - ``LANE_ROTATION[l]``
     - RO
     - 0
     - [4:0]
   * - 0x0130 + l
     - ``LANE_CYCLE[l]``
     - RO
     - 0
     - [3:0] locked strobe cycle
   * - 0x0140, 0x0141
     - ``BX``
     - RO
     - 0
     - 12 bits
   * - 0x0142 to 0x0144
     - ``ORBIT_COUNT``
     - RO
     - 0
     - 24 bits
   * - 0x0148
     - ``ACTIVE_LATENCY``
     - RO
     - 16
     -
   * - 0x0149
     - ``ACTIVE_ALIGN``
     - RO
     - 8
     -
   * - 0x014A, 0x014B
     - ``ACTIVE_ORBIT_LEN``
     - RO
     - 3564
     -
   * - 0x0200 to 0x0207
     - ``WDATA``
     - RW
     - 0
     - 64-bit staging word, byte 0 is bits 7:0
   * - 0x0208, 0x0209
     - ``WADDR``
     - RW
     - 0
     - 9-bit SRAM address, bit 8 is the bank
   * - 0x020A
     - ``WCMD``
     - WO
     - 0
     - 0x01 write ``WDATA`` to ``WADDR``, 0x02 read ``WADDR`` into ``WDATA``
   * - 0x020B
     - ``WSTATUS``
     - RO
     - 0
     - [0] ``BUSY``, [1] ``DONE``, [2] ``REFUSED``, [3] ``SINGLE``, [4]
       ``DOUBLE``; cleared by the next ``WCMD``
   * - 0x0300 + 2i
     - ``COUNTER[i]``
     - RO
     - 0
     - 16-bit saturating counters, table below

A ``WCMD`` write is refused with ``ERROR.ACTIVE_WRITE`` when ``WADDR`` is
in the active bank, and ends with ``DONE`` and ``REFUSED`` set. A read of
either bank is allowed and returns the corrected word, with ``SINGLE`` or
``DOUBLE`` reporting what the decoder found. ``WCMD`` writes are shadow
writes and are refused while a commit is pending, which leaves ``WSTATUS``
unchanged. ``WDATA`` and ``WADDR`` must not be written while ``BUSY`` is
set.

``COMMIT_STATE`` reads load from ``x_w``, switch in crossing ``x_0`` and
copy from ``x_0 + 1`` until the commit ends. ``STATUS.LOADED`` is set from
cycle 0 of ``x_0`` and cleared by ``LOAD_FAIL``.

A ``WCMD`` access is carried out only once ``INIT_DONE`` is set and while
the weight store runs no shadow check, ring load or shadow copy. Until then
it waits with ``BUSY`` set, even where the loader leaves SRAM cycles free. The
refusal of a write is decided with the bank roles of the cycle in which the
access is carried out. A read that waited through a commit therefore
returns the bank that ``WADDR`` names after the load and the copy, and a
write whose bank has become active meanwhile is refused.

Counters
~~~~~~~~

Each counter saturates at 0xFFFF and is cleared by
``CONTROL.CLEAR_COUNTERS``. A counter counts the cycles in which at least
one of its events occurred.

.. list-table::
   :header-rows: 1

   * - i
     - Counter
   * - 0 to 6
     - Triplicated-register mismatches in timing, aligner, normalizer, MAC
       array, weight store, frame builder and slow control
   * - 7
     - Weight SRAM single errors corrected, at every read that meets one
   * - 8
     - Weight SRAM double errors, at every read that meets one
   * - 9
     - Alignment-buffer ECC corrections
   * - 10
     - Delay-line ECC corrections
   * - 11
     - Ring parity repairs delivered
   * - 12
     - Fast-command codes corrected
   * - 13
     - Fast-command codes detected as uncorrectable
   * - 14
     - Orbit errors
   * - 15
     - Lock losses
   * - 16
     - Stamp mismatches (alignment buffers and delay line)
   * - 17
     - Dropped frames on a latency change
   * - 18
     - Crossing-history ECC corrections
   * - 19
     - Bunch-phase marker errors

ECC events of buffer entries that have not been written since the first
slot are not counted. Ring words are not reset, and the repairs that
replace their power-up content before ``INIT_DONE`` are not counted either,
so counter 11 reads zero after a reset with no upset.

An upset in a triplicated register is counted at least once, on the counter
of its own unit. Where the upset copy feeds the matching copy of another
triplicated register before the vote repairs it, that register disagrees
for a cycle too, so the same upset can add one count to that register's
counter as well (for example a timing copy seen by the frame builder, or
the weight store's result copy loaded into its bus register).

Configuration commit
--------------------

Software writes the shadow registers and the shadow weight bank, then
writes ``CONTROL.COMMIT``. The new set applies whole at an orbit boundary,
and no frame mixes two sets.

MAC slot ``M(x)`` runs from cycle 7 of crossing ``x`` to cycle 6 of
``x + 1``. It computes the convolution of the frame read in ``x - 1`` and
the dense layer of the frame read in ``x - 2``, and MAC cycle ``m`` is its
cycle ``m``.

#. Validation. The commit is refused at once, and nothing changes, when a
   commit is already pending (``COMMIT_BUSY``), when ``L`` is outside 8 to
   16, ``A`` outside 1 to 15 or ``A + 5 > L`` (``COMMIT_LATENCY``), or when
   ``N`` is below 64 (``COMMIT_ORBIT``). Each check that fails sets its
   own bit, so one ``COMMIT`` can set several. Otherwise the commit is
   pending from this write on.
#. Check. The weight store reads all 253 shadow words. A double error
   refuses the commit (``COMMIT_SRAM``) and ends it. The check starts only
   once ``INIT_DONE`` is set. A commit accepted before then is held, not
   refused. It is pending from the write, ``COMMIT_STATE`` reads
   check, and the check starts within two cycles of ``INIT_DONE`` rising.
#. Armed. The reload window starts in the first crossing with BX
   ``N - 25 + A`` (active ``N`` and ``A``) that begins with the commit
   armed. If an orbit error brings BX to 0 while the commit is armed, the
   window starts in that crossing instead.
#. Load. In cycle 0 of the window's first crossing ``x_w`` the bank roles
   swap and the loader starts rewriting every ring word from the new active
   bank, word ``23m + q`` in MAC cycle ``m`` of slot ``M(x_w + q)``. A
   repair delivered in the same MAC cycle takes the port, and every later
   word of that MAC cycle moves one slot on. ``L``, ``A`` and ``N`` switch
   at the first orbit boundary (BX 0) at or after ``x_w``. Let ``x_0`` be
   the first crossing that begins with the loader finished and at least
   ``A`` crossings after that boundary.
   Frames read in crossings ``x_w - 2`` to ``x_0 - 1`` are empty with
   ``RELOAD``. The frame read in ``x_0`` is the first of the new set. In the
   normal case it is tagged BX 0.
#. Switch and copy. Every frame-configuration register applies from the
   frame read in ``x_0``. The weight store copies the new active bank into
   the shadow bank. The commit stops pending when the copy is done and the
   frame read in ``x_0`` has left the frame builder.

Frames read in crossings ``x_w - 2`` onwards are counted from the window's
start, so a commit with orbit length ``N`` empties ``27`` frames in the
normal case, tagged ``N - 27`` to ``N - 1``. Because the loader needs 253
SRAM reads at one per cycle, it finishes 23 crossings after ``x_w`` when no
repair takes its cycles.

A commit ends (applied, refused or failed) within ``N + 142`` crossings of
the ``COMMIT`` write, or of ``INIT_DONE`` for a commit taken before it,
with ``N`` the orbit length active while it is armed. The check takes at
most 258 cycles and the armed wait at most ``N`` crossings. From ``x_w`` the
load, the copy into the shadow bank at four cycles per word and the frame
read in ``x_0`` take at most 1,283 cycles, so a commit is pending for at
most 1,541 cycles outside its armed wait. Each ring repair served while the
commit is pending can add one crossing.

If the loader meets a double error (possible only through an upset after
the check), the load stops at that word and the commit ends with
``LOAD_FAIL``. For a word due in MAC cycle ``m`` of slot ``M(x)``, slots
from ``M(x + 1)`` on run with no weight set when ``m`` is 3 or less, and
from ``M(x + 2)`` on when ``m`` is 4 or more. Every frame whose convolution
or dense slot runs with no set is empty with ``NOT_LOADED``, and shadow
writes reopen. Software rewrites the shadow bank and commits again.

Before the first commit, ``NOT_LOADED`` frames are sent. ``SET_ID`` is 0
before the first commit and toggles at every ``x_0``.

Scrubber
--------

The scrubber reads the 512 SRAM addresses in turn, from 0 to 511 and back
to 0, one address in every cycle in which no repair, initialization, check,
load, copy, window access or write-back uses the port. It starts with
address 0 in the cycle after the last initialization write. We call one
pass over the 512 addresses a sweep. With the port otherwise idle a sweep
takes 512 cycles, just under 47 crossings.

- A scrub read that finds a single error counts it on counter 7. The
  scrubber then reads nothing for two cycles and writes the corrected word
  back in the first cycle after them in which the port is free. The sweep
  goes on with the next address in the free cycle after the write-back.
- A scrub read that finds a double error counts it on counter 8 and
  changes nothing. A double error is therefore counted once in every sweep
  until the word is rewritten.

Every other read of the SRAM (check, loader, copy, repair and window)
counts the error it meets in the same way, so a single error is counted
once by the scrubber and once by each read that meets it before the
write-back.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Behaviour
   * - Fast-command byte one bit off a codeword
     - Corrected and counted
   * - Fast-command byte two bits off
     - Treated as IDLE and counted
   * - ORBIT_START not on BX ``N - 1``
     - BX resynchronised, frame marked ``ORBIT_ERR``, counted
   * - Link strobe missing or off cycle once
     - Ignored, captures at the locked cycle
   * - SYNC missing at its crossing
     - Tolerated once, lock dropped and counted on the second
       consecutive orbit
   * - Alignment-buffer single error
     - Corrected and counted
   * - Alignment-buffer double error or stamp mismatch
     - Lane reads zero, ``LANE_ERR``, counted
   * - Ring word parity failure
     - Frame flagged ``WEIGHT_ERR``, word reloaded in the next slot,
       repair counted
   * - Weight SRAM single error
     - Corrected on read, written back by the scrubber within a sweep,
       counted at every read
   * - Weight SRAM double error
     - Word never delivered to a ring, counted at every read, once per
       sweep by the scrubber
   * - Delay-line single error
     - Corrected and counted
   * - Delay-line double error or stamp mismatch
     - Empty ``STAMP`` frame, counted
   * - ``bx_marker`` off cycle 0
     - Counted, slot unchanged

Meeting requests
----------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Ring repair, ring loader, window access and scrubber on the SRAM
     - One port, served in that order. A loader word that loses the port
       is retried in the next slot. A window access waits for
       ``INIT_DONE`` and until no check, load or copy runs, then for a free
       cycle.
       The scrubber uses what is left.
   * - Repair and loader on the weight bus
     - Repair wins. A repair is read from the bank of the set that its
       delivery slot runs, which for slot ``M(x)`` is the bank active in
       cycle 4 of crossing ``x``. A repair delivered into ``M(x_w - 1)``
       after the swap therefore reads the old active bank, which stays
       intact until the copy.
   * - Window write and scrubber write-back to one address
     - The window write wins and the pending write-back is cancelled.
   * - Shadow write while a commit is pending
     - Refused, ``SHADOW_REFUSED``.
   * - ``COMMIT`` while a commit is pending
     - Refused, ``COMMIT_BUSY``.
   * - ``COMMIT`` after the window start of this orbit
     - Taken for the next orbit's window.
   * - ORBIT_START early while the commit is armed
     - The window starts at that boundary, where ``L``, ``A`` and ``N``
       switch.
   * - ORBIT_START early while the loader runs
     - ``L``, ``A`` and ``N`` switch there; frames stay ``RELOAD`` until
       ``x_0``.
   * - Two fast commands in one crossing
     - Impossible, one code per crossing.
   * - ``LINK_RESET`` and ``LANE_REALIGN`` together
     - Both drop lock, the order is free.
   * - ``CLEAR_COUNTERS`` and an event in the same cycle
     - The counter reads zero afterwards.
