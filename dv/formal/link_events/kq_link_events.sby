# kq_link_events: every accepted entry fires once, in the cycle the time base
# equals its target, and nothing fires otherwise.
# Unbounded proof by k-induction (depth 4) at a 6-bit time base and four
# entries, with slot-by-slot agreement against the reference as invariants.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top kq_link_events_formal kq_pkg.sv kq_link_events.sv kq_link_events_formal.sv
prep -top kq_link_events_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/link/kq_link_events.sv
kq_link_events_formal.sv
