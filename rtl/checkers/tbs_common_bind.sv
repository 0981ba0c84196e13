// Checker binds for the shared wrappers
bind tbs_ram_1r1w tbs_ram_1r1w_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_1r1w_checker (
    .clk         (clk),
    .write_enable(write_enable),
    .write_addr  (write_addr),
    .write_data  (write_data),
    .read_enable (read_enable),
    .read_addr   (read_addr),
    .read_data   (read_data)
);

bind tbs_fifo tbs_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);

bind tbs_reset_sync tbs_reset_sync_checker u_reset_sync_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_n_sync(rst_n_sync)
);

bind tbs_sync tbs_sync_checker #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_sync_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .async_data(async_data),
    .sync_data (sync_data)
);
