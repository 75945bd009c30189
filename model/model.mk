model:
	@echo "model: no model yet" && false
