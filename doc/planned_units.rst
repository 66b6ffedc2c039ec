Rules for units not yet built
=============================

The template matcher, fitter, Kuhn-Munkres solver, permutation search and
calibration fetch are not built yet. The rules below were settled while the
main path was specified, because they constrain the units that are built.
Each rule has a case in the test plan (:doc:`verification`).

Template matcher
----------------

Two candidates can lie within each other's plus or minus 3-pixel search, for
example two ions of width 1.2 at (20, 20) and (23, 23). If each candidate
took the best score anywhere in its search, both would settle on the brighter
peak, one ion would never be fitted, and each would subtract the other's
model as a neighbour. The matcher must therefore choose each candidate's best
offset only among the placements nearer to that candidate than to any other
candidate of the frame (ties go to the earlier candidate in raster order). It
starts matching a candidate only once the detector has emitted every
candidate within six rows below it, so that all competing candidates are
known.

Permutation search
------------------

A swap hypothesis can be declared only when every site whose species it
changes had a measured ion in that frame. All hypotheses are still scored. A
coasting or empty site scores zero for every species, and without this rule
a dark ion beside a lost ion can make a swap with the empty site win every
frame, which is a false reorder.

When a reorder event has been merged in the event queue (see
:doc:`interface`, Events), the block sends the complete confirmed order as a
numbered series of order-report events before any further reorder event,
because a merged count cannot tell the sequencer which sites moved.

The track table reports every site removal and insertion to the permutation
search, which removes or inserts the matching confirmed entry. A new site
acquires its species on its own, without a global clear, and acquisition of a
single site sends an order-acquired event, never a reorder event.

Calibration fetch
-----------------

The row-0 calibration prefetch of a frame uses the window origin of the set
captured for that frame. When a commit is captured at an abort, the row-0
data is fetched again with the new origin before the pixel that starts the
new frame is taken, and ``tready`` stays low meanwhile.
