TESTS += test-scheduler

SCHEDULER_BUILD = $(BUILD)/scheduler
SCHEDULER_FILES = dv/unit/scheduler/scheduler.f

test-scheduler:
	mkdir -p $(SCHEDULER_BUILD)
	$(SIM_RUN) -f $(SCHEDULER_FILES) --top tb_cbd_scheduler | tee $(SCHEDULER_BUILD)/test-scheduler.log
