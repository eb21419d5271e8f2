bind irz_out_pack irz_out_pack_sva #(
    .EntryBytes(EntryBytes),
    .Region    (Region)
) u_pack_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .entry_valid_i(entry_valid_i),
    .entry_ready_i(entry_ready_o),
    .entry_addr_i (entry_addr_i),
    .entry_data_i (entry_data_i),
    .drained_i    (drained_o),
    .beat_valid_i (beat_valid_o),
    .beat_ready_i (beat_ready_i),
    .beat_i       (beat_o),
    .cur_valid_i  (cur_valid_q),
    .cur_beat_i   (cur_beat_q),
    .cur_data_i   (cur_data_q),
    .cur_lanes_i  (cur_lanes_q),
    .queue_count_i(queue_count),
    .queue_read_i (u_queue.read_ptr_q),
    .queue_write_i(u_queue.write_ptr_q),
    .queue_next_i (u_queue.storage_q[!u_queue.read_ptr_q])
);
