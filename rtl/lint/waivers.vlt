`verilator_config
// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

// The results unit reports idle for its checker; job control waits on the
// trailer handshake instead.
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_top.v" -match "*'results_idle'*"

// FIELD = 0 removes the fetch engine's field path in the refinement engine,
// so its field ports are left open there and their inputs are unused.
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_fetch.v" -match "*'prm_fwr_base'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_fetch.v" -match "*'prm_field_wr'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_fetch.v" -match "*'m_axi_awready'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_fetch.v" -match "*'m_axi_wready'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_fetch.v" -match "*'m_axi_bresp'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_fetch.v" -match "*'m_axi_bvalid'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_fetch.v" -match "*'fw_*'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_fetch.v" -match "*'wr_valid'[3]*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_fetch_cur.v" -match "*'prm_field_base'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_fetch_cur.v" -match "*'prm_field_pitch'*"

// The refinement engine's reads have a fixed latency and the sequencer delays
// each slot to meet its tiles, so the response valids and tags are read only by
// the top's checker. Lane 1's final-pass framing equals lane 0's, which the bi
// unit takes, and the checker asserts it.
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_frac_top.v" -match "*'results_idle'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_frac_top.v" -match "*'win_rs_valid'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_frac_top.v" -match "*'win_rs_tag'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_frac_top.v" -match "*'cb_rs_valid'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_frac_top.v" -match "*'cb_rs_tag'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_frac_top.v" -match "*'fin_valid'[1]*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_frac_top.v" -match "*'fin_first'[1]*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_frac_top.v" -match "*'fin_last'[1]*"
