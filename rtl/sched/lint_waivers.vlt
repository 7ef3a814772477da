`verilator_config

// The scheduler reads the enable, quiesce, pacing base and quantum fields of the port configuration.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched*.sv" -match "*'i_cfg'*"
// Token times keep the low 12 bits of the tick count.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_job.sv" -match "*'i_time'*"
// Only the groups that the pick needs are read from the context.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched*.sv" -match "*'i_ctx*'*"
// The response reads the op kind, lock and piece index of its op table entry; the stage 1 view reads the head slot and turn of its op.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched.sv" -match "*'rsp_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched.sv" -match "*'stage_cap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched.sv" -match "*'stage_chain'*"
// The pipeline's busy and response-wait flags are read by the testbench's idle-cause monitor.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched.sv" -match "*'op_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched.sv" -match "*'rsp_waiting'*"
// Each job stage reads the captured fields its step needs, and the last stage record carries every field, of which the decision reads the results.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_job.sv" -match "*'c?'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_job.sv" -match "*'s5_r'*"
// Refill keeps whole tokens; the fraction below one token is dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_job.sv" -match "*'j_refill_prod_r'*"
// The job pipeline reads the PSN fields of the head resend piece only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_job.sv" -match "*'i_retx_piece'*"
// A probe carries only its QP and PSN into the ready queue.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_retx.sv" -match "*'i_probe'*"
// The resend queues read the slot, kind and status of a fetch result.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_retx.sv" -match "*'i_fetched'*"
// A flush only wakes the QP so it can return its slot; its status is not needed here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_in.sv" -match "*'i_flush'*"
// The decision reads only the captured fields, sizing results, piece fields and fetch result fields that its ops need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_decide.sv" -match "*'i_cap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_decide.sv" -match "*'i_job'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_decide.sv" -match "*'i_piece'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_decide.sv" -match "*'fetched_r'*"
// The write-back reads the mask and the written fields of the decision alone.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_wb.sv" -match "*'i_dec'*"
// The output registers read the job, fetch, append and arm orders of the decision alone.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/tsh_sched_out.sv" -match "*'i_dec'*"
