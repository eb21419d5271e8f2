bind irz_cmd_proc irz_cmd_ring_sva u_ring_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .access_i      (queue_access),
    .write_i       (queue_write),
    .offset_i      (queue_offset),
    .wdata_i       (queue_wdata),
    .refuse_i      (queue_refuse),
    .rdata_i       (queue_rdata),
    .reserve_i     (reserve),
    .take_i        (take),
    .issued_i      (issued),
    .issued_queue_i(issued_queue),
    .rec_i         (rec_o),
    .ack_i         (ack)
);
