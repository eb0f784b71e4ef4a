import pytest

from dsc_tb.runner import run
from dsc_tb.seeds import seeds


def run_fft(direction, N, seed=1):
    module = "dsc_fft" if direction == "forward" else "dsc_ifft"
    run(
        toplevel=module,
        filelist=module,
        test_module="tb_fft",
        build_name=f"{module[4:]}_{N}" + (f"_seed{seed}" if seed != 1 else ""),
        parameters={"N": N},
        extra_env={"DSC_N": str(N), "DSC_FFT_DIR": direction, "DSC_SEED": str(seed)},
    )


@pytest.mark.parametrize("seed", seeds())
@pytest.mark.parametrize("direction", ["forward", "inverse"])
def test_fft_reduced(direction, seed):
    run_fft(direction, 256, seed)


@pytest.mark.slow
@pytest.mark.parametrize("direction", ["forward", "inverse"])
def test_fft_full(direction):
    run_fft(direction, 2048)
