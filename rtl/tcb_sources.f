+incdir+rtl
rtl/tcb_acq_hold.v
rtl/tcb_atomic.v
rtl/tcb_atomic_add.v
rtl/tcb_atomic_alu.v
rtl/tcb_burst_table.v
rtl/tcb_cam_compare.v
rtl/tcb_cam_decode.v
rtl/tcb_cam_encode.v
rtl/tcb_conflict_cam.v
rtl/tcb_credit_count.v
rtl/tcb_credit_return.v
rtl/tcb_csr.v
rtl/tcb_fabric_ack.v
rtl/tcb_fabric_acq.v
rtl/tcb_fabric_age.v
rtl/tcb_fabric_if.v
rtl/tcb_fabric_queue.v
rtl/tcb_fabric_rel.v
rtl/tcb_rr_pick.v
rtl/tcb_fill_buffer.v
rtl/tcb_ingress.v
rtl/tcb_ingress_stream_map.v
rtl/tcb_ingress_ar.v
rtl/tcb_ingress_rsplit.v
rtl/tcb_ingress_split.v
rtl/tcb_ingress_wdata.v
rtl/tcb_line_buffer.v
rtl/tcb_order.v
rtl/tcb_order_arb.v
rtl/tcb_order_ring.v
rtl/tcb_order_stream.v
rtl/tcb_progress.v
rtl/tcb_qos_arb.v
rtl/tcb_qos_arb_bulk.v
rtl/tcb_qos_arb_compact.v
rtl/tcb_qos_arb_lat.v
rtl/tcb_qos_arb_pick.v
rtl/tcb_qos_arb_resv.v
rtl/tcb_ram_1r1w.v
rtl/tcb_rd_entry.v
rtl/tcb_rd_return.v
rtl/tcb_rd_return_table.v
rtl/tcb_rd_tracker.v
rtl/tcb_skid.v
rtl/tcb_snoop.v
rtl/tcb_turn_count.v
rtl/tcb_wr_entry.v
rtl/tcb_find_first.v
rtl/tcb_wr_hold_pick.v
rtl/tcb_wr_pick.v
rtl/tcb_wr_tracker.v
rtl/tcb_iocb.v
