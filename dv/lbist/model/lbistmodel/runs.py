# ============================================================================
# runs.py : whole runs of the model without case files
# ============================================================================
from . import block as bk
from .scenario import Scenario


def selftest_signature(config, core=None, faults=(), xsources_unknown_ok=False, **settings):
    """Signature, start edge and done edge of one START self-test run on the
    core (the row's standard core by default) with the given settings
    (write_settings names) and faults [(kind, chain, flop), ...]."""
    sc = Scenario(config, 'signature')
    if core is not None:
        sc.use_core(core.copy())
    sc.reset()
    for kind, chain, flop in faults:
        sc.fault(kind, chain, flop)
    if settings:
        sc.write_settings(**settings)
    # GOLDEN is left alone, so the run may fail, and only its signature counts
    a = sc.start()
    done = sc.wait_done()
    run = sc.last_run()
    return run.signature, a, done


def reset_run(config, core=None):
    """The row's reset run started by por_start on its standard core, as the
    GOLDEN reset value of a test row is defined. Returns (signature, a, done
    edge)."""
    sc = Scenario(config, 'reset run')
    if core is not None:
        sc.use_core(core.copy())
    sc.set_por(1)
    sc.reset()
    done = sc.wait_done()
    run = sc.last_run()
    if not run.signature or run.signature[1]:
        raise bk.ModelError('reset run of row %d has an unknown signature' % config)
    return run.signature[0], run.a, done


def golden(config):
    """GOLDEN reset value of a test row: the model's signature of the row's
    reset run on the row's standard testbench core."""
    return reset_run(config)[0]


def core_after_first_capture(config, core=None, **settings):
    """Core flop values right after the capture sequence of load 1 of a
    START self-test run (fault free)."""
    sc = Scenario(config, 'capture')
    if core is not None:
        sc.use_core(core.copy())
    sc.reset()
    if settings:
        sc.write_settings(**settings)
    st = sc.settings()
    a = sc.start()
    g1 = a + 1 + 2 * st.s + (st.l - 1) * st.d
    sc.run_to(g1 + 2 * st.s + st.p)
    return [list(chain) for chain in sc.core.values]
