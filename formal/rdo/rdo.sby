[tasks]
roles
reads
core_cover
port
port_cover

[options]
roles: mode bmc
roles: depth 22
reads: mode bmc
reads: depth 18
core_cover: mode cover
core_cover: depth 24
port: mode bmc
port: depth 12
port_cover: mode cover
port_cover: depth 20

[engines]
roles: abc bmc3
reads: abc bmc3
core_cover: smtbmc yices
port: abc bmc3
port_cover: smtbmc yices

[script]
roles: read_slang -I . slp_pkg.sv slp_rdo_pkg.sv slp_fifo.sv cost_rows_free.sv slp_rdo_cost.sv slp_rdo_store.sv slp_rdo_pick.sv rdo_core_props.sv --top rdo_core_props
reads: read_slang -I . -D RDO_READS slp_pkg.sv slp_rdo_pkg.sv slp_fifo.sv cost_rows_free.sv slp_rdo_cost.sv slp_rdo_store.sv slp_rdo_pick.sv rdo_core_props.sv --top rdo_core_props
core_cover: read_slang -I . slp_pkg.sv slp_rdo_pkg.sv slp_fifo.sv cost_rows_free.sv slp_rdo_cost.sv slp_rdo_store.sv slp_rdo_pick.sv rdo_core_props.sv --top rdo_core_props
port: read_slang -I . slp_pkg.sv slp_avc_pkg.sv slp_rdo_pkg.sv slp_rdo_port_queue.sv slp_rdo_port.sv rdo_port_props.sv --top rdo_port_props
port_cover: read_slang -I . slp_pkg.sv slp_avc_pkg.sv slp_rdo_pkg.sv slp_rdo_port_queue.sv slp_rdo_port.sv rdo_port_props.sv --top rdo_port_props
roles: prep -top rdo_core_props
reads: prep -top rdo_core_props
core_cover: prep -top rdo_core_props
port: prep -top rdo_port_props
port_cover: prep -top rdo_port_props
roles: flatten
roles: cutpoint w:state_rd_data
core_cover: flatten
core_cover: cutpoint w:state_rd_data
async2sync
setundef -undriven -anyseq

[files]
../../rtl/include/slp_assert.svh
../../rtl/pkg/slp_pkg.sv
../../rtl/rdo/slp_rdo_pkg.sv
../../rtl/common/slp_fifo.sv
../../rtl/rdo/slp_rdo_cost.sv
../../rtl/rdo/slp_rdo_store.sv
../../rtl/rdo/slp_rdo_pick.sv
../../rtl/avc/slp_avc_pkg.sv
../../rtl/rdo/slp_rdo_port_queue.sv
../../rtl/rdo/slp_rdo_port.sv
cost_rows_free.sv
rdo_core_props.sv
rdo_port_props.sv
