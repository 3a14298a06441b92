"""hk_uart models, benches and their pytest runners: the UART receiver model, the frame model
and the cycle model of the block."""
