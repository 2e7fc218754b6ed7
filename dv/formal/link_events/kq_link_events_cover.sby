# kq_link_events cover: a full queue, three firing cycles after the watched
# entry, and a firing cycle with two entries still held.

[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang --top kq_link_events_formal kq_pkg.sv kq_link_events.sv kq_link_events_formal.sv
prep -top kq_link_events_formal

[files]
../../../rtl/common/kq_pkg.sv
../../../rtl/link/kq_link_events.sv
kq_link_events_formal.sv
