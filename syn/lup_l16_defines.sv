// build constants of the 16-layer build, read ahead of the package
`define LUP_USERS 16
`define LUP_WR_DATA_WIDTH 512
