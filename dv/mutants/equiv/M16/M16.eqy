# M16 changes only the reset value of y_prefix_ended_q. The flag is read only in
# the y prefix, and every block reaches that phase through a block start, which
# clears the flag. That argument needs the walk's history, so the loop through
# state_q, its candidate changes, the pick among them, the request and descriptor
# formed from it, resolved, issue_state, hold_state_q and the resets that go with
# them is left unmatched, together with the reset of the wrapper, and is proved as
# one sequential partition from reset by PDR. Every other net is matched by name and
# proved as a cut point. The ports of the flattened candidate, form and context
# instances are other names of the loop's nets and are left unmatched as well. A
# matched rst_ni of an instance would become a free input, and the loop would then
# start from any state rather than from reset.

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
gold-nomatch u_req.y_prefix_ended_q
gate-nomatch u_req.y_prefix_ended_q
gold-nomatch u_req.y_prefix_ended
gate-nomatch u_req.y_prefix_ended
gold-nomatch u_req.state_q
gate-nomatch u_req.state_q
gold-nomatch u_req.state_d
gate-nomatch u_req.state_d
gold-nomatch u_req.resolved
gate-nomatch u_req.resolved
gold-nomatch u_req.candidate
gate-nomatch u_req.candidate
gold-nomatch u_req.candidate_reset
gate-nomatch u_req.candidate_reset
gold-nomatch u_req.candidate_start
gate-nomatch u_req.candidate_start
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
gold-nomatch u_req.issue_reset
gate-nomatch u_req.issue_reset
gold-nomatch u_req.push_desc
gate-nomatch u_req.push_desc
gold-nomatch u_req.push_entry
gate-nomatch u_req.push_entry
gold-nomatch u_req.group_mid
gate-nomatch u_req.group_mid
gold-nomatch u_req.live_ctx
gate-nomatch u_req.live_ctx
gold-nomatch u_req.present
gate-nomatch u_req.present
gold-nomatch u_req.accept
gate-nomatch u_req.accept
gold-nomatch u_req.issue_state
gate-nomatch u_req.issue_state
gold-nomatch u_req.hold_state_q
gate-nomatch u_req.hold_state_q
gold-nomatch u_req.resolved_reset
gate-nomatch u_req.resolved_reset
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
gold-nomatch u_req.candidate_ctx
gate-nomatch u_req.candidate_ctx
gold-nomatch u_req.candidate_ctx_ok
gate-nomatch u_req.candidate_ctx_ok

# initial values are kept (xprop off), so the wrapper's first cycle resets both copies
[strategy pdr]
use sby
xprop off
engine abc pdr
