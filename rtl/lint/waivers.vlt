`verilator_config
// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

// The results unit reports idle for its checker; job control waits on the
// trailer handshake instead.
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_top.v" -match "*'results_idle'*"

// FIELD = 0 removes the fetch engine's field path in the refinement engine,
// so its field ports are left open there and their inputs are unused.
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'prm_frd_base'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'prm_fwr_base'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'prm_field_pitch'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'prm_coloc'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'prm_field_wr'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_awid'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_awaddr'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_awlen'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_awsize'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_awburst'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_awlock'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_awcache'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_awprot'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_awqos'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_awvalid'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_awready'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_wdata'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_wstrb'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_wlast'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_wvalid'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_wready'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_bid'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_bresp'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_bvalid'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'m_axi_bready'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'cl_wr_valid'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'cl_wr_slot'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'cl_wr_urow'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'cl_wr_data'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'fw_valid'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'fw_ready'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'fw_col'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'fw_row'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'fw_urow'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'fw_strb'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_frac_top.v" -match "*'fw_data'"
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

// COLOC = 0 removes the predictor unit's co-located store and field writer in
// the lookahead engine, so their inputs and the slot that indexes the store are
// unused there.
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_pred.v" -match "*'q_slot'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_pred.v" -match "*'cl_wr_*'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_pred_retire.v" -match "*'prm_width'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_pred_retire.v" -match "*'prm_two_ref'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_pred_retire.v" -match "*'fw_ready'*"

// The lookahead engine has no stream, so it takes no trailer fields, and its
// jobs end on the summary response, so the search unit's done is left open.
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'trl_tag'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'trl_status'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'done'"

// FIELD = 0 removes the fetch engine's field writes, so the lookahead engine
// leaves their write channel outputs open. Its writer owns the block's write
// channels.
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_awid'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_awaddr'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_awlen'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_awsize'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_awburst'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_awlock'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_awcache'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_awprot'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_awqos'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_awvalid'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_wdata'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_wstrb'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_wlast'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_wvalid'"
lint_off -rule PINCONNECTEMPTY -file "rtl/kme_la_top.v" -match "*'m_axi_bready'"

