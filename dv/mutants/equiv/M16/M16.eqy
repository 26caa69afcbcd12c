# M16 changes only the reset value of ky_term_q. The flag is read only in the y
# prefix, and every block reaches that phase through a block start, which clears
# the flag. That argument needs the walk's history, so the loop through seq_q, its
# candidate changes, the pick among them, the request and descriptor formed from it,
# res, nx, hold_nx_q and the knowledge resets is left unmatched,
# together with the reset of the wrapper, and is proved as one sequential partition
# from reset by PDR. Every other net is matched by name and proved as a cut point.
# The ports of the flattened candidate, form and context instances are other names of
# the loop's nets and are left unmatched as well. A matched rst_ni of an instance would become a
# free input, and the loop would then start from any state rather than from reset.

[gold]
read_slang -DSYNTHESIS -I gold gold/slp_pkg.sv gold/slp_hevc_pkg.sv gold/slp_hevc_dec_candidate.sv gold/slp_hevc_dec_ctx.sv gold/slp_hevc_dec_form.sv gold/slp_hevc_dec_req.sv dec_req_reset_wrap.sv --top dec_req_reset_wrap
prep -flatten -top dec_req_reset_wrap

[gate]
read_slang -DSYNTHESIS -I gate gate/slp_pkg.sv gate/slp_hevc_pkg.sv gate/slp_hevc_dec_candidate.sv gate/slp_hevc_dec_ctx.sv gate/slp_hevc_dec_form.sv gate/slp_hevc_dec_req.sv dec_req_reset_wrap.sv --top dec_req_reset_wrap
prep -flatten -top dec_req_reset_wrap

[match *]
gold-nomatch started_q
gate-nomatch started_q
gold-nomatch start_rst_n
gate-nomatch start_rst_n
gold-nomatch u_req.rst_ni
gate-nomatch u_req.rst_ni
gold-nomatch u_req.ky_term_q
gate-nomatch u_req.ky_term_q
gold-nomatch u_req.y_term
gate-nomatch u_req.y_term
gold-nomatch u_req.seq_q
gate-nomatch u_req.seq_q
gold-nomatch u_req.seq_d
gate-nomatch u_req.seq_d
gold-nomatch u_req.res
gate-nomatch u_req.res
gold-nomatch u_req.cand
gate-nomatch u_req.cand
gold-nomatch u_req.cand_reset
gate-nomatch u_req.cand_reset
gold-nomatch u_req.cand_take
gate-nomatch u_req.cand_take
gold-nomatch u_req.pick
gate-nomatch u_req.pick
gold-nomatch u_req.ctx
gate-nomatch u_req.ctx
gold-nomatch u_req.ctx_ok
gate-nomatch u_req.ctx_ok
gold-nomatch u_req.want
gate-nomatch u_req.want
gold-nomatch u_req.want_ok
gate-nomatch u_req.want_ok
gold-nomatch u_req.req
gate-nomatch u_req.req
gold-nomatch u_req.desc
gate-nomatch u_req.desc
gold-nomatch u_req.iss_reset
gate-nomatch u_req.iss_reset
gold-nomatch u_req.push_desc
gate-nomatch u_req.push_desc
gold-nomatch u_req.push_entry
gate-nomatch u_req.push_entry
gold-nomatch u_req.fill_mid
gate-nomatch u_req.fill_mid
gold-nomatch u_req.live_ctx
gate-nomatch u_req.live_ctx
gold-nomatch u_req.present
gate-nomatch u_req.present
gold-nomatch u_req.accept
gate-nomatch u_req.accept
gold-nomatch u_req.nx
gate-nomatch u_req.nx
gold-nomatch u_req.hold_nx_q
gate-nomatch u_req.hold_nx_q
gold-nomatch u_req.res_reset
gate-nomatch u_req.res_reset
gold-nomatch u_req.apply_reset
gate-nomatch u_req.apply_reset
gold-nomatch u_req.g_form*
gate-nomatch u_req.g_form*
gold-nomatch u_req.form_*
gate-nomatch u_req.form_*
gold-nomatch u_req.u_candidate.*
gate-nomatch u_req.u_candidate.*
gold-nomatch u_req.g_ctx*
gate-nomatch u_req.g_ctx*
gold-nomatch u_req.cand_ctx
gate-nomatch u_req.cand_ctx
gold-nomatch u_req.cand_ok
gate-nomatch u_req.cand_ok

# initial values are kept (xprop off), so the wrapper's first cycle resets both copies
[strategy pdr]
use sby
xprop off
engine abc pdr
