"""Measured figures against their targets, apart from the functional checks."""
from xml.etree import ElementTree


class FigureShortfall(AssertionError):
    """A measured figure short of its target.

    An expected-failure mark accepts this exception alone, so only the comparison
    of a test's named figure may raise it. Every other check raises its own error.
    """


def raise_recorded_shortfall(results_file):
    """Raise FigureShortfall when a cocotb run failed on nothing but a missed figure.

    The simulator runs apart from pytest, so the runner only exits with an error
    code. The results file names the exception of every failed cocotb test, and
    we raise the shortfall again on the pytest side when it is the only one.
    """
    try:
        cases = list(ElementTree.parse(results_file).getroot().iter("testcase"))
    except (OSError, ElementTree.ParseError):
        return
    failures = [element for case in cases for element in case if element.tag in ("failure", "error")]
    if failures and all(element.get("type") == FigureShortfall.__name__ for element in failures):
        raise FigureShortfall("; ".join(element.get("message", "") for element in failures)) from None
