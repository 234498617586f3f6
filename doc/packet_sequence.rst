Packet sequence
===============

The receiver acquires one packet at a time. The packet sequencer
(``ck_rx_ctrl``) follows each packet from the detector's trigger to the
moment its last sample has entered the input, and then lets the detector look
for the next one. The framer issues the packet's windows from the alignment
buffer on its own schedule, so the tail of one packet can still be in the
FFT, the estimator and the equalizer while the next packet is being acquired.
Two packet contexts make this overlap safe: each packet gets a packet bit at
its trigger, its settings are copied into the context slot of that bit, and
every window tag carries the bit.

You can read the sequencer's state in the status registers. The rules that a
model needs (cycle timing, the re-arm index, the strobe table) are in the
arithmetic specification, in the section on the alignment buffer, framer and
packet sequencer.

States
------

.. list-table::
   :header-rows: 1
   :widths: 14 8 44 34

   * - State
     - Code
     - What the receiver is doing
     - Antenna mask in use
   * - idle
     - 0
     - Disabled. The detector is not armed and nothing is acquired.
     - committed settings
   * - search
     - 1
     - The detector is armed and looks for a plateau.
     - committed settings
   * - acquisition
     - 2
     - The detector has triggered and frozen the gain. It accumulates the
       coarse frequency estimate, confirms the trigger, and waits for the
       plateau to fall.
     - the packet's context
   * - fine search
     - 3
     - Fine timing searches LS1 and LS2 for the frame start.
     - the packet's context
   * - run
     - 4
     - The decision is made and the framer issues the packet's windows. The
       sequencer waits for the packet's last sample to enter the input.
     - the packet's context

Normal packet
-------------

After enable is set, the sequencer moves from idle to search and arms the
detector. At the detector's trigger the sequencer strobes ``agc_freeze``, the
committed packet settings are copied into the context slot of the next packet
bit, that bit becomes the current packet, and the state moves to acquisition.
The plateau fall (``fall_valid``) opens the fine search. A decision that
passes the sync checks moves the state to run, and the next trigger will take
the other packet bit.

In run the sequencer counts the packet's symbols as they enter the input. The
packet ends at ``R = start + backoff + 512 + (num_data + 1) * P``, the first
sample after the body of its last data symbol, moved by one sample for every
slip the framer has accepted, where ``start`` is the first sample of the LS1
window. Two cycles after the input has delivered sample ``R - 1`` the
sequencer strobes ``rearm`` and ``agc_release`` and returns to search. The
detector can therefore trigger on a packet that follows directly, while the
framer is still issuing the last windows of the previous one.

Resume pair
-----------

Every re-arm names the pair at which the detector resumes its search, so
input gaps never move it. The sequencer sends it as ``rearm_pidx`` with
``rearm``. All sums below are pair indices modulo 2^15, and "the later of"
compares them as signed 15-bit differences.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Re-arm
     - Resume pair
   * - sync failure
     - ``D``, the later of ``m_S + 46`` and ``m_C + 38``
   * - last sample of the packet entered, ``num_data`` below 16
     - the later of ``floor((R - 1) / 2) + 2`` and ``D + num_data + 2``
   * - last sample of the packet entered, ``num_data`` 16 or more
     - ``floor((R - 1) / 2) + 2``

``m_S`` and ``m_C`` are the pairs that complete the decision, as the fine
timing arithmetic defines them, and ``R`` is the re-arm index. Without input
gaps each resume pair is the pair that the input presents in the cycle of
``rearm``. The second term at the packet end applies when the decision comes
after the input has passed some of the packet's bounds, which only a short
packet allows. For 16 or more data symbols ``floor((R - 1) / 2)`` lies more
than 4,000 pairs after ``D + num_data`` for every accepted setting, so the
first term is always the later one. The two terms are compared only below
16 data symbols, where they lie less than 2^14 pairs apart and the signed
15-bit difference cannot wrap. A false trigger needs no resume pair, because
the detector searches again from the next sample.

Events
------

.. list-table::
   :header-rows: 1
   :widths: 30 16 16 38

   * - Event
     - From
     - To
     - Strobes and counters
   * - enable set
     - idle
     - search
     - none
   * - trigger
     - search
     - acquisition
     - detection counted, ``agc_freeze``
   * - false trigger (``false_trig``)
     - acquisition
     - search
     - false trigger counted, ``agc_release``, the detector re-arms itself
   * - plateau fall (``fall_valid``)
     - acquisition
     - fine search
     - none
   * - decision passed (``dec_ok`` set)
     - fine search
     - run
     - none
   * - sync failure (``dec_ok`` clear)
     - fine search
     - search
     - sync failure counted, ``agc_release``, ``rearm``
   * - last sample of the packet entered
     - run
     - search
     - ``agc_release``, ``rearm`` (the packet is counted when its last window
       has been issued)
   * - enable cleared
     - any but idle
     - idle
     - ``seq_abort``, and ``agc_release`` if the gain is frozen

An event that does not belong to the current state is ignored. The detector
and fine timing produce their events only in the states shown, and the
sequencer checks this with assertions.

Gain strobes
------------

The sequencer drives both gain strobes, and the receiver passes them to its
ports unchanged. The sequencer keeps a record of whether the gain is frozen
at the ports. A freeze is given only while the gain is free and a release
only while it is frozen, so the strobes alternate, starting with a freeze,
and never meet. The gain is frozen throughout acquisition, fine search and
run. A freeze and the release of a false trigger come in the cycle of the
detector's event. A release after a sync failure, a packet end or a disable
comes one cycle after the event.

The detector can see a trigger and a false trigger in one pair, on its two
samples. Bit 0 of the detector's ``trig_sidx`` gives the order. A trigger on
sample 0 comes before the false trigger, and a trigger on sample 1 comes
after it. The sequencer counts both events in either order.

* A trigger followed by its own false trigger can come only in search. The
  sequencer freezes the gain in that cycle, stays in search, and releases
  the gain in the next cycle.
* If the next pair brings a new trigger, that release is not given. The gain
  stays frozen, no freeze is strobed, and the new acquisition continues with
  it. If the next pair again holds a trigger and its false trigger, no strobe
  is given and the release is still owed.
* A false trigger followed by a new trigger can come only in acquisition.
  The sequencer strobes nothing, copies the committed settings into the
  current packet's slot (the packet bit stays the same, as after any false
  trigger), and stays in acquisition to follow the new trigger.

Packet bits
-----------

The first packet after reset gets bit 0. A packet that passes its sync checks
gives the next packet the other bit. A packet that ends in a false trigger or
a sync failure gives its bit to the next packet, because it never issued a
window. The slot of a packet whose windows are still being issued is
therefore never overwritten.

Cut packet
----------

When the alignment buffer would overwrite samples that a packet still needs,
the framer cuts the packet and issues none of its remaining windows. The
sequencer does not take part. It stays in run until the packet's last sample
has entered, re-arms at ``R`` as for any packet, and counts only the slips
that the framer acknowledged before the cut. The detector therefore resumes
its search after the cut packet's samples, and the next packet is received
normally.

Enable cleared
--------------

Clearing enable stops the receiver at once. Take ``w`` as the cycle of the
access phase of the write that clears ENABLE. The sequencer sees enable low
from cycle ``w + 1``, goes to idle, and strobes ``seq_abort`` to fine timing,
the framer and the derotator in ``w + 2``. If a packet holds the gain frozen, the release
comes in ``w + 2``, or in ``w + 1`` with a false trigger in that cycle. A
trigger in ``w + 1`` is frozen and released one cycle later, and it is not
counted. The framer issues no further window. A window that it has already
started completes its 256 cycles, so the FFT never sees a partial window.

The units below the framer still finish the windows that were issued, so
the receiver drains for 1,024 cycles, from ``w + 1`` to ``w + 1024``,
whatever you write to ENABLE in that time. The interface specification,
section Enable, lists what the drain holds back. The sequencer stays idle
during the drain and STATE reads idle. If you set enable again with a write
in cycle ``w'``, the sequencer leaves idle in cycle ``max(w' + 2, w + 1026)``
and starts in search with the committed settings. The pair that reaches the
detector in that cycle is the first one searched, so a packet that arrives
during the drain can be missed.

Reset
-----

Reset returns the sequencer to idle, clears both context slots and gives the
next packet bit 0. The framer drops both packet records and stops any window
at once, and the alignment buffer forgets its write progress. Samples, tags
and strobes are accepted from the first cycle after reset.
