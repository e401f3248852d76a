// the command net differs only where no command is offered, and the skid loads only offered ones
assign relation = !gold.cmd_valid || gold.cmd == gate.cmd;
