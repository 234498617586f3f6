Arithmetic specification
========================

This specification gives every word width, rounding and saturation point of
the receive engine, unit by unit, in enough detail to write a bit-exact model
without the RTL. Where the model and the RTL disagree, this document decides
which is fixed. The shared types and widths are those of the package
``ck_pkg``.

Rounding to nearest means adding 2^(s-1) and shifting right arithmetically
by s, so that halves round towards plus infinity, unless a section says
otherwise. Saturation clamps to the most negative and most positive values of
the target width.

.. include:: arith/common.rst
.. include:: arith/input.rst
.. include:: arith/detect.rst
.. include:: arith/derotate.rst
.. include:: arith/timing.rst
.. include:: arith/framer.rst
.. include:: arith/fft.rst
.. include:: arith/bin_store.rst
.. include:: arith/chest.rst
.. include:: arith/pilot_track.rst
.. include:: arith/equalize.rst
.. include:: arith/out_buffer.rst
