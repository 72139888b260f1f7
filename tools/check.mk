TOOL_COMMANDS := poppy gatesyn laypnr eqcheck verilator slang verible-verilog-format

.PHONY: check-tools
check-tools:
	@missing=0; for tool in $(TOOL_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; missing=1; }; \
	done; exit $$missing
