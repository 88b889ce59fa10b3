`verilator_config
// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

// The write channels serve the field write-back, which is not built yet, so
// their inputs are not read.
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_top.v" -match "*'m_axi_awready'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_top.v" -match "*'m_axi_wready'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_top.v" -match "*'m_axi_bid'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_top.v" -match "*'m_axi_bresp'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_top.v" -match "*'m_axi_bvalid'*"

// Field bases, field pitch and the predictor enables are captured with the
// job for the field and predictor paths, which are not built yet.
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_top.v" -match "*'job_active'*"

// The results unit reports idle for its checker; job control waits on the
// trailer handshake instead.
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_top.v" -match "*'results_idle'*"
