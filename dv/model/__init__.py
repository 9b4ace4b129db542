import os

# One BLAS thread. The model's matrix products are small and many, and threads
# of its own only fight the simulations that run beside it.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
