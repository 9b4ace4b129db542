# Model reports: the decision-directed update and the accuracy budget (not tests)
.PHONY: study-track
study-track:
	@mkdir -p $(BUILD)/study_track
	$(PYTHON) -m dv.model.study_track --jobs $(JOBS) > $(BUILD)/study_track/report.txt
	@cat $(BUILD)/study_track/report.txt

# Accuracy budget of the model's fixed-point steps (a report, not a test)
.PHONY: study-accuracy
study-accuracy:
	@mkdir -p $(BUILD)/study_accuracy
	$(PYTHON) -m dv.model.accuracy --channels 6 > $(BUILD)/study_accuracy/report.txt
	@cat $(BUILD)/study_accuracy/report.txt
