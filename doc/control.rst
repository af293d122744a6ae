Adaptation and sequencing
=========================

This document specifies ``avr_adapt`` and ``avr_seq``. Neither unit is built
in this release. The rules below bind their implementation, and the cases
that test them are listed in the test plan (``verification.rst``) as not yet
run. Until the units exist the lane runs in manual mode: software loads the
coefficients, estimates, levels and trims and sets the enables in ``ENABLE``.

Ownership
---------

Every enable and mode has one owner at a time. The sequencer owns the enables
in automatic mode and the registers own them in manual mode. An adapted value
is owned by ``avr_adapt`` while its group is unfrozen and by the registers
while it is frozen. A register write to a value that adaptation owns is
refused with ``pslverr_o`` and has no effect.

Adaptation
----------

The engine runs decimated sign-sign LMS from the slicer decisions and error
signs. It adapts the FFE taps of the active bank, the detector estimates
``H0`` and ``H1``, the four levels and the sub-ADC trims. Each group has its
own freeze bit and step size, and every adapted value is clamped to its
register range.

* The level span (``LEVEL[3] - LEVEL[0]``) is held as the scale reference.
  The levels adapt through a common offset and the two inner levels. The FFE
  main tap is held as the equalizer's gain reference.
* While the CDR loop is closed the first pre-cursor tap is not adapted, so the
  two loops cannot trade sampling phase against pre-cursor.
* Trim updates are decision directed. A sub-ADC's offset moves with the sign
  of the slicer error at its positions, and its gain with that sign times the
  sign of the decision. The mean of all offset trims and the mean of all gain
  trims are held at their programmed values.
* Every FFE bank swap reloads the accumulators from the new active bank and
  discards the error votes gathered with the old bank, including those still
  in the pipeline. Without this a swap that falls between two updates would be
  overwritten by the next update. If a swap and an update fall in the same
  cycle, the swap wins.

Start set
~~~~~~~~~

A start set of FFE taps, estimates, levels and trims is held in registers that
adaptation never writes. Its reset value has a main tap of +1.0 and all other
taps zero. It is loaded into the adapted values on every entry to CDR acquire,
including the first after either reset. A lane whose adapted values have
drifted (for example after loss of signal, or from random initial
coefficients with an inverted main tap) therefore always re-acquires from a
known equalizer.

Sequencer
---------

In automatic mode the sequencer steps through CDR acquire, equalizer adapt,
detector estimates, codeword lock and data valid. Each step has an exit
condition and a programmable timeout.

* Loss of signal or loss of CDR lock restarts from CDR acquire.
* Loss of codeword lock alone restarts the hunt. A timeout of the lock step
  also returns to the hunt, never onward.
* After a programmable number of consecutive lock-step timeouts the sequencer
  restarts from CDR acquire with the start set. This bounds re-acquisition
  when the equalizer itself has been damaged while CDR lock stayed.
* ``payload_valid_o`` never rises without codeword lock.

At a symbol error rate near 1e-3 a clean pair is not certain, so the hunt can
pass the true offset on one sweep. The re-acquisition bound is therefore
stated per attempt, together with the probability that another attempt is
needed at a stated error rate.
