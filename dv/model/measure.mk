# Target figures measured in the reference model (outside CI)

MEASURE_PY = PYTHONPATH=dv/model $(PYTHON)

.PHONY: measure measure-timing measure-frequency measure-evm measure-sampling measure-detect-fall

measure: measure-timing measure-frequency measure-evm measure-sampling measure-detect-fall

measure-timing:
	$(MEASURE_PY) dv/model/measure_timing.py

measure-frequency:
	$(MEASURE_PY) dv/model/measure_frequency.py

measure-evm:
	$(MEASURE_PY) dv/model/measure_evm.py

measure-sampling:
	$(MEASURE_PY) dv/model/measure_sampling.py

# Longest distance from a real packet's trigger to its completed fall
measure-detect-fall:
	$(MEASURE_PY) dv/model/measure_fall.py
