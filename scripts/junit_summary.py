"""Summarize a pytest JUnit XML file.

Prints the known issues (expected failures) and, on its last line, the
passed and failed counts. Fails when the file is missing or holds no test.
"""

import sys
import xml.etree.ElementTree as ET


def main(path):
    try:
        root = ET.parse(path).getroot()
    except (OSError, ET.ParseError) as error:
        print(f"cannot read test results: {error}")
        return 1
    passed = failed = known = 0
    for case in root.iter("testcase"):
        name = f"{case.get('classname')}::{case.get('name')}"
        skipped = case.find("skipped")
        if skipped is not None and skipped.get("type") == "pytest.xfail":
            known += 1
            print(f"KNOWN ISSUE {name}: {skipped.get('message', '')}")
        elif skipped is not None:
            failed += 1
            print(f"SKIPPED COUNTS AS FAILED {name}")
        elif case.find("failure") is not None or case.find("error") is not None:
            failed += 1
            print(f"FAILED {name}")
        else:
            passed += 1
    if passed + failed == 0:
        print("no test ran")
        return 1
    print(f"tests: {passed} passed, {failed} failed, {known} known issues")
    print(passed, failed)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
